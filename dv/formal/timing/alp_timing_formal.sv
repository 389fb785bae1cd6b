// Timing recovery formal harness

`include "alp_defines.vh"

module alp_timing_formal (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 full_rst_n,
    input wire                                 cfg_role_master,
    input wire                                 cfg_mode_100tx,
    input wire [                          1:0] cfg_rx_pair,
    input wire [  `ALP_PAIRS*2*`ALP_SYM_W-1:0] dec_sym,
    input wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0] eq_err,
    input wire [   `ALP_PAIRS*`ALP_TILT_W-1:0] ffe_tilt,
    input wire [                `ALP_MU_W-1:0] kp,
    input wire [                `ALP_MU_W-1:0] ki,
    input wire [                `ALP_MU_W-1:0] ko,
    input wire [                `ALP_MU_W-1:0] ka,
    input wire                                 loop_run,
    input wire                                 loop_hold,
    input wire [               `ALP_PAIRS-1:0] common_mask,
    input wire [               `ALP_PAIRS-1:0] offset_run,
    input wire [               `ALP_PAIRS-1:0] pair_start,
    input wire [               `ALP_PAIRS-1:0] pair_retry,
    input wire [               `ALP_PAIRS-1:0] cursor_hold,
    input wire [               `ALP_PAIRS-1:0] energy_det,
    input wire                                 loop_clear,
    input wire                                 held_load,
    input wire [  `ALP_PAIRS*`ALP_PHASE_W-1:0] held_phase,
    input wire [              `ALP_FREQ_W-1:0] held_freq
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer PHASE_W = `ALP_PHASE_W;

    wire [NP*PHASE_W-1:0] phase_code;
    wire [        NP-1:0] code_walking;
    wire [`ALP_FREQ_W-1:0] loop_freq;
    wire                  sat_event;

    // Role, mode and every control input are free, and may change in any clock
    alp_timing u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .full_rst_n     (full_rst_n),
        .cfg_role_master(cfg_role_master),
        .cfg_mode_100tx (cfg_mode_100tx),
        .cfg_rx_pair    (cfg_rx_pair),
        .dec_sym        (dec_sym),
        .eq_err         (eq_err),
        .ffe_tilt       (ffe_tilt),
        .kp             (kp),
        .ki             (ki),
        .ko             (ko),
        .ka             (ka),
        .loop_run       (loop_run),
        .loop_hold      (loop_hold),
        .common_mask    (common_mask),
        .offset_run     (offset_run),
        .pair_start     (pair_start),
        .pair_retry     (pair_retry),
        .cursor_hold    (cursor_hold),
        .energy_det     (energy_det),
        .loop_clear     (loop_clear),
        .held_load      (held_load),
        .held_phase     (held_phase),
        .held_freq      (held_freq),
        .phase_code     (phase_code),
        .code_walking   (code_walking),
        .loop_freq      (loop_freq),
        .sat_event      (sat_event)
    );

    reg                   started_reg = 1'b0;
    reg                   checked_reg = 1'b0;
    reg  [NP*PHASE_W-1:0] code_prev_reg;

    // Start in a reset of both domains, which implies the core reset
    always @(*) begin
        if (!started_reg) assume (!full_rst_n);
        if (!full_rst_n) assume (!rst_n);
    end

    // Check each clock that follows a clock without a reset of both domains or a load, a core reset included
    always @(posedge clk) begin
        started_reg   <= 1'b1;
        code_prev_reg <= phase_code;
        checked_reg   <= started_reg & full_rst_n & ~held_load;
    end

    genvar p;

    // Every code moves at most one step per clock, modulo 128
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_step
            wire [PHASE_W-1:0] step;

            assign step = phase_code[p*PHASE_W+:PHASE_W] - code_prev_reg[p*PHASE_W+:PHASE_W];

            always @(*) begin
                if (checked_reg) begin
                    assert (step == 7'd0 || step == 7'd1 || step == 7'd127);
                end
            end
        end
    endgenerate

endmodule
