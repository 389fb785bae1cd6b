// Snapshot consistency harness

// Reduce the cancellers and the shadow buffer. The RTL reads these sizes from the shared header,
// which its include guard then keeps from being read again.
`include "alp_defines.vh"
`include "alp_canc_taper.vh"
`undef ALP_EC_TAPS
`define ALP_EC_TAPS 32
`undef ALP_NEXT_TAPS
`define ALP_NEXT_TAPS 24
`undef ALP_SHADOW_WORDS
`define ALP_SHADOW_WORDS 40
`undef ALP_SHADOW_ADDR_W
`define ALP_SHADOW_ADDR_W 6
`undef ALP_XFER_LANES
`define ALP_XFER_LANES 10
`undef ALP_COEF_W
`define ALP_COEF_W 14

module alp_snapshot_formal (
    input wire                          clk,
    input wire                          core_rst_n,
    input wire                          apb_rst_n,
    input wire                          op_start,
    input wire [                   1:0] op_code,
    input wire [       `ALP_FILT_W-1:0] op_filter,
    input wire                          cfg_mode_100tx,
    input wire                          seq_idle,
    input wire                          diag_snap_req,
    input wire                          scan_busy,
    input wire                          scan_done,
    input wire [`ALP_SHADOW_ADDR_W-1:0] scan_address,
    input wire                          apb_write,
    input wire [`ALP_SHADOW_ADDR_W-1:0] apb_address,
    input wire [       `ALP_COEF_W-1:0] apb_data,
    input wire [       `ALP_LINE_W-1:0] tx_line,
    input wire [     3*`ALP_LINE_W-1:0] tx_lines,
    input wire [   2*`ALP_CERR_W-1:0]   canc_err,
    input wire [       `ALP_MU_W-1:0]   ec_mu,
    input wire [       `ALP_MU_W-1:0]   next_mu,
    input wire                          ec_adapt,
    input wire                          next_adapt,
    input wire                          canc_off,
    input wire                          ec_clear,
    input wire [                   2:0] next_clear
);

    localparam integer W = `ALP_COEF_W;
    localparam integer WORDS = `ALP_SHADOW_WORDS;
    localparam integer EC_TAPS = `ALP_EC_TAPS;
    localparam integer NEXT_TAPS = `ALP_NEXT_TAPS;
    localparam integer FILTERS = 4;

    wire                     op_busy;
    wire                     op_done;
    wire                     op_error;
    wire                     op_aborted;
    wire                     diag_done;
    wire [`ALP_GROUP_W-1:0]  grp_next;
    wire [`ALP_FILTERS-1:0]  op_sel;
    wire                     op_snapshot;
    wire                     op_preload;
    wire                     shadow_wr_en;
    wire [`ALP_GROUP_W-1:0]  shadow_wr_group;
    wire [`ALP_GROUP_W-1:0]  shadow_rd_group;
    wire [`ALP_FILTERS-1:0]  bank_valid;
    wire                     scan_start;
    wire [`ALP_XFER_W-1:0]   pre_data;
    wire [`ALP_COEF_W-1:0]   word_data;
    wire                     transfer_active;
    wire                     shadow_write;

    wire                     ec_cap_valid;
    wire [`ALP_GROUP_W-1:0]  ec_cap_group;
    wire [`ALP_XFER_W-1:0]   ec_cap_data;
    wire                     next_cap_valid;
    wire [`ALP_GROUP_W-1:0]  next_cap_group;
    wire [`ALP_XFER_W-1:0]   next_cap_data;
    wire                     cap_valid;
    wire [`ALP_GROUP_W-1:0]  cap_group;
    wire [`ALP_XFER_W-1:0]   cap_data;

    // Coefficient operation control
    alp_coef_ctl u_coef_ctl (
        .clk            (clk),
        .core_rst_n     (core_rst_n),
        .apb_rst_n      (apb_rst_n),
        .op_start       (op_start),
        .op_code        (op_code),
        .op_filter      (op_filter),
        .cfg_mode_100tx (cfg_mode_100tx),
        .seq_idle       (seq_idle),
        .diag_snap_req  (diag_snap_req),
        .cfg_diag_pair  (2'd0),
        .op_busy        (op_busy),
        .op_done        (op_done),
        .op_error       (op_error),
        .op_aborted     (op_aborted),
        .diag_done      (diag_done),
        .grp_next       (grp_next),
        .op_sel         (op_sel),
        .op_snapshot    (op_snapshot),
        .op_preload     (op_preload),
        .cap_valid      (cap_valid),
        .cap_group      (cap_group),
        .shadow_wr_en   (shadow_wr_en),
        .shadow_wr_group(shadow_wr_group),
        .shadow_rd_group(shadow_rd_group),
        .bank_cleared   ({`ALP_FILTERS{1'b0}}),
        .bank_valid     (bank_valid),
        .scan_start     (scan_start),
        .scan_busy      (scan_busy),
        .scan_done      (scan_done)
    );

    // Shadow buffer, written by software only while no operation runs, as alp_regs decodes it
    assign transfer_active = op_busy || op_start;
    assign shadow_write    = apb_write && core_rst_n && !transfer_active;

    alp_regs_shadow u_shadow (
        .clk            (clk),
        .capture_en     (shadow_wr_en),
        .capture_group  (shadow_wr_group),
        .capture_data   (cap_data),
        .write_en       (shadow_write),
        .address        (apb_address),
        .write_data     (apb_data),
        .transfer_active(transfer_active),
        .transfer_group (shadow_rd_group),
        .scan_active    (scan_busy),
        .scan_address   (scan_address),
        .group_data     (pre_data),
        .word_data      (word_data)
    );

    // Echo and NEXT cancellers of pair A
    alp_ec u_ec (
        .clk        (clk),
        .rst_n      (core_rst_n),
        .tx_line    (tx_line),
        .canc_err   (canc_err),
        .mu         (ec_mu),
        .adapt      (ec_adapt),
        .canc_off   (canc_off),
        .clear      (ec_clear),
        .grp_next   (grp_next),
        .op_sel     (op_sel[`ALP_FILT_EC]),
        .op_snapshot(op_snapshot),
        .op_preload (op_preload),
        .pre_data   (pre_data),
        .cap_valid  (ec_cap_valid),
        .cap_group  (ec_cap_group),
        .cap_data   (ec_cap_data),
        .est        (),
        .sat_event  ()
    );

    alp_next u_next (
        .clk        (clk),
        .rst_n      (core_rst_n),
        .tx_lines   (tx_lines),
        .canc_err   (canc_err),
        .mu         (next_mu),
        .adapt      (next_adapt),
        .canc_off   (canc_off),
        .clear      (next_clear),
        .grp_next   (grp_next),
        .op_sel     (op_sel[`ALP_FILT_NEXT+:3]),
        .op_snapshot(op_snapshot),
        .op_preload (op_preload),
        .pre_data   (pre_data),
        .cap_valid  (next_cap_valid),
        .cap_group  (next_cap_group),
        .cap_data   (next_cap_data),
        .est        (),
        .sat_event  ()
    );

    // Combine the capture buses as the top level does
    assign cap_valid = ec_cap_valid | next_cap_valid;
    assign cap_group = ec_cap_group | next_cap_group;
    assign cap_data  = ec_cap_data | next_cap_data;

    // Start in both resets, and pass commands only while the machine is free, as alp_regs does
    reg started_reg = 1'b0;

    always @(posedge clk) begin
        started_reg <= 1'b1;
    end

    always @(*) begin
        if (!started_reg) begin
            assume (!core_rst_n && !apb_rst_n);
        end
        assume (!(op_start && op_busy));
    end

    // Check the four banks, each padded with zero words to the shadow size
    alp_snapshot_check #(
        .FILTERS(FILTERS),
        .WORDS  (WORDS),
        .WIDTH  (W)
    ) u_check (
        .clk         (clk),
        .core_rst_n  (core_rst_n),
        .apb_rst_n   (apb_rst_n),
        .op_sel      ({op_sel[`ALP_FILT_NEXT+:3], op_sel[`ALP_FILT_EC]}),
        .op_snapshot (op_snapshot),
        .op_done     (op_done),
        .op_error    (op_error),
        .bank_words  ({{((WORDS - NEXT_TAPS) * W) {1'b0}}, u_next.g_canc[2].u_core.coef,
                       {((WORDS - NEXT_TAPS) * W) {1'b0}}, u_next.g_canc[1].u_core.coef,
                       {((WORDS - NEXT_TAPS) * W) {1'b0}}, u_next.g_canc[0].u_core.coef,
                       {((WORDS - EC_TAPS) * W) {1'b0}}, u_ec.u_core.coef}),
        .shadow_words(u_shadow.words)
    );

endmodule
