// Timing recovery checker

module alp_timing_check #(
    parameter integer PHASE_W = 7,
    parameter integer FRAC_W  = 17
) (
    input wire               clk,
    input wire               rst_n,
    input wire               cfg_role_master,
    input wire               cfg_mode_100tx,
    input wire               held_load,
    input wire               search_start,
    input wire [PHASE_W-1:0] code_a,
    input wire [ FRAC_W-1:0] phase_frac,
    input wire               search_done
);

    logic [PHASE_W-1:0] code_prev;
    logic               step_checked;

    // Keep the previous code and whether a load replaced it
    always @(posedge clk) begin
        code_prev    <= code_a;
        step_checked <= rst_n & ~held_load;
    end

    // The steered code moves at most one step per clock, modulo 128
    assert property (@(posedge clk) disable iff (!rst_n)
        (step_checked && (!cfg_role_master || cfg_mode_100tx)) |->
            (code_a == code_prev || code_a == code_prev + 1'b1 || code_a == code_prev - 1'b1))
    else $error("timing check: code A moved from %0d to %0d in one clock", code_prev, code_a);

    // The phase register stays within one code
    assert property (@(posedge clk) disable iff (!rst_n) phase_frac != {1'b1, {(FRAC_W - 1) {1'b0}}})
    else $error("timing check: phase register reached minus one code");

    // Only a new search clears the done flag
    assert property (@(posedge clk) disable iff (!rst_n) $fell(search_done) |-> $past(search_start))
    else $error("timing check: search_done fell without search_start");

endmodule

bind alp_timing alp_timing_check u_timing_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg_role_master(cfg_role_master),
    .cfg_mode_100tx (cfg_mode_100tx),
    .held_load      (held_load),
    .search_start   (search_start),
    .code_a         (phase_reg[6:0]),
    .phase_frac     (frac_reg),
    .search_done    (search_done_reg)
);
