// Snapshot consistency checker

`include "alp_defines.vh"

module alp_snapshot_check #(
    parameter integer FILTERS = 16,
    parameter integer WORDS   = 96,
    parameter integer WIDTH   = 16
) (
    input wire                           clk,
    input wire                           core_rst_n,
    input wire                           apb_rst_n,
    input wire [FILTERS-1:0]             op_sel,
    input wire                           op_snapshot,
    input wire                           op_done,
    input wire                           op_error,
    input wire [FILTERS*WORDS*WIDTH-1:0] bank_words,
    input wire [WORDS*WIDTH-1:0]         shadow_words
);

    localparam integer RUN_W = 3;
    localparam [RUN_W-1:0] SNAPSHOT_CLOCKS = 3'd4;

    reg  [RUN_W-1:0]       run_reg      [0:FILTERS-1];
    reg  [FILTERS-1:0]     snap_sel;
    reg  [FILTERS-1:0]     at_end;
    reg                    check_reg;
    reg  [WORDS*WIDTH-1:0] expected_reg;
    wire                   consistent;
    integer                f;

    // Find the clock after the fourth snapshot clock of a filter
    always @(*) begin
        snap_sel = op_sel & {FILTERS{op_snapshot}};
        for (f = 0; f < FILTERS; f = f + 1) begin
            at_end[f] = !snap_sel[f] && run_reg[f] == SNAPSHOT_CLOCKS;
        end
    end

    // Take the vector that the filter uses in that clock, every update issued before it included
    always @(posedge clk) begin
        check_reg <= |at_end;
        for (f = 0; f < FILTERS; f = f + 1) begin
            run_reg[f] <= !snap_sel[f] ? {RUN_W{1'b0}} : (&run_reg[f]) ? run_reg[f] : run_reg[f] + 1'b1;
            if (at_end[f]) begin
                expected_reg <= bank_words[f*WORDS*WIDTH+:WORDS*WIDTH];
            end
        end
    end

    // A snapshot that ends without error holds exactly that vector in the next clock
    assign consistent = !(check_reg && op_done && !op_error) || shadow_words == expected_reg;

`ifdef ALP_FORMAL
    always @(*) begin
        if (core_rst_n && apb_rst_n) begin
            assert (consistent);
        end
    end
`else
    assert property (@(posedge clk) disable iff (!core_rst_n || !apb_rst_n)
                     check_reg && op_done && !op_error |-> shadow_words == expected_reg)
    else $error("snapshot_check: shadow buffer differs from the bank at the snapshot clock");
`endif

endmodule

// Check the echo and NEXT cancellers of every pair, the NEXT banks padded with zero words
`ifndef ALP_FORMAL
bind alp_top alp_snapshot_check #(
    .FILTERS(16),
    .WORDS  (96),
    .WIDTH  (16)
) u_snapshot_check (
    .clk         (clk),
    .core_rst_n  (core_rst_n),
    .apb_rst_n   (apb_rst_n),
    .op_sel      (op_sel[15:0]),
    .op_snapshot (op_snapshot),
    .op_done     (op_done),
    .op_error    (op_error),
    .bank_words  ({
                   {(56 * 16) {1'b0}},
                   g_pair[3].u_slice.u_next.g_canc[2].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[3].u_slice.u_next.g_canc[1].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[3].u_slice.u_next.g_canc[0].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[2].u_slice.u_next.g_canc[2].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[2].u_slice.u_next.g_canc[1].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[2].u_slice.u_next.g_canc[0].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[1].u_slice.u_next.g_canc[2].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[1].u_slice.u_next.g_canc[1].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[1].u_slice.u_next.g_canc[0].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[0].u_slice.u_next.g_canc[2].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[0].u_slice.u_next.g_canc[1].u_core.coef,
                   {(56 * 16) {1'b0}},
                   g_pair[0].u_slice.u_next.g_canc[0].u_core.coef,
                   g_pair[3].u_slice.u_ec.u_core.coef,
                   g_pair[2].u_slice.u_ec.u_core.coef,
                   g_pair[1].u_slice.u_ec.u_core.coef,
                   g_pair[0].u_slice.u_ec.u_core.coef
    }),
    .shadow_words(u_regs.u_shadow.words)
);
`endif
