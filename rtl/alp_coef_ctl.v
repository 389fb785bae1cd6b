// Coefficient operation control

`include "alp_defines.vh"

module alp_coef_ctl (
    input  wire                                          clk,
    input  wire                                          core_rst_n,
    input  wire                                          apb_rst_n,
    input  wire                                          op_start,
    input  wire [1:0]                                    op_code,
    input  wire [`ALP_FILT_W-1:0]                        op_filter,
    input  wire                                          cfg_mode_100tx,
    input  wire                                          seq_idle,
    input  wire                                          diag_snap_req,
    input  wire [1:0]                                    cfg_diag_pair,
    output wire                                          op_busy,
    output wire                                          op_done,
    output wire                                          op_error,
    output wire                                          op_aborted,
    output wire                                          diag_done,
    output wire [`ALP_GROUP_W-1:0]                       grp_phase,
    output wire [`ALP_FILTERS-1:0]                       op_sel,
    output wire                                          op_snapshot,
    output wire                                          op_preload,
    input  wire                                          cap_valid,
    input  wire [`ALP_GROUP_W-1:0]                       cap_group,
    output wire                                          shadow_wr_en,
    output wire [`ALP_GROUP_W-1:0]                       shadow_wr_group,
    output wire [`ALP_GROUP_W-1:0]                       shadow_rd_group,
    input  wire [`ALP_FILTERS-1:0]                       bank_cleared,
    output wire [`ALP_FILTERS-1:0]                       bank_valid,
    output wire                                          scan_start,
    input  wire                                          scan_busy,
    input  wire                                          scan_done
);

    // Interface stub: outputs held at zero until the unit body lands
    assign op_busy = {($bits(op_busy)){1'b0}};
    assign op_done = {($bits(op_done)){1'b0}};
    assign op_error = {($bits(op_error)){1'b0}};
    assign op_aborted = {($bits(op_aborted)){1'b0}};
    assign diag_done = {($bits(diag_done)){1'b0}};
    assign grp_phase = {($bits(grp_phase)){1'b0}};
    assign op_sel = {($bits(op_sel)){1'b0}};
    assign op_snapshot = {($bits(op_snapshot)){1'b0}};
    assign op_preload = {($bits(op_preload)){1'b0}};
    assign shadow_wr_en = {($bits(shadow_wr_en)){1'b0}};
    assign shadow_wr_group = {($bits(shadow_wr_group)){1'b0}};
    assign shadow_rd_group = {($bits(shadow_rd_group)){1'b0}};
    assign bank_valid = {($bits(bank_valid)){1'b0}};
    assign scan_start = {($bits(scan_start)){1'b0}};

endmodule
