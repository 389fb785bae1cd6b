// Timing recovery checker

module alp_timing_check #(
    parameter integer PAIRS    = 4,
    parameter integer PHASE_W  = 7,
    parameter integer FRAC_W   = 17,
    parameter integer OFFSET_W = 13
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        full_rst_n,
    input wire                        held_load,
    input wire [   PAIRS*PHASE_W-1:0] codes,
    input wire [          FRAC_W-1:0] phase_frac,
    input wire [(PAIRS-1)*OFFSET_W-1:0] offset_frac,
    input wire [           PAIRS-1:0] common_pairs,
    input wire [           PAIRS-1:0] offset_run
);

    logic [PAIRS*PHASE_W-1:0] codes_prev;
    logic                     step_checked;

    // Keep the previous codes and whether a reset of both domains replaced them
    always @(posedge clk) begin
        codes_prev   <= codes;
        step_checked <= full_rst_n;
    end

    for (genvar p = 0; p < PAIRS; p++) begin : g_pair
        wire [PHASE_W-1:0] code;
        wire [PHASE_W-1:0] code_prev;
        wire [PHASE_W-1:0] step;

        assign code      = codes[p*PHASE_W+:PHASE_W];
        assign code_prev = codes_prev[p*PHASE_W+:PHASE_W];
        assign step      = code - code_prev;

        // Every code moves at most one step per clock, modulo 128, in every role and mode and through a core reset
        assert property (@(posedge clk) disable iff (!full_rst_n)
            step_checked |-> (step == '0 || step == PHASE_W'(1) || step == '1))
        else $error("timing check: code %0d moved from %0d to %0d in one clock", p, code_prev, code);

        // The offset fractions of codes B to D stay within one code
        if (p > 0) begin : g_offset
            assert property (@(posedge clk) disable iff (!rst_n)
                offset_frac[(p-1)*OFFSET_W+:OFFSET_W] != {1'b1, {(OFFSET_W - 1) {1'b0}}})
            else $error("timing check: offset fraction of pair %0d reached minus one code", p);
        end
    end

    // The phase register, which code A's offset loop uses in master role, stays within one code
    assert property (@(posedge clk) disable iff (!rst_n) phase_frac != {1'b1, {(FRAC_W - 1) {1'b0}}})
    else $error("timing check: phase register reached minus one code");

    // No pair is in the common sum while its offset loop runs
    assert property (@(posedge clk) disable iff (!rst_n) (common_pairs & offset_run) == '0)
    else $error("timing check: pairs %b in the common sum with their offset loops running", common_pairs & offset_run);

endmodule

bind alp_timing alp_timing_check u_timing_check (
    .clk         (clk),
    .rst_n       (rst_n),
    .full_rst_n  (full_rst_n),
    .held_load   (held_load),
    .codes       (phase_reg),
    .phase_frac  (frac_reg),
    .offset_frac ({g_offset[3].offset_reg, g_offset[2].offset_reg, g_offset[1].offset_reg}),
    .common_pairs(common_pairs),
    .offset_run  (offset_run)
);
