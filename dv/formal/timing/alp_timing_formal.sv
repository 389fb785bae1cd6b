// Timing recovery formal harness

`include "alp_defines.vh"

module alp_timing_formal (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire                                 cfg_mode_100tx,
    input wire [                `ALP_PAIRS-1:0] det_mask,
    input wire [                `ALP_PAIRS-1:0] energy_det,
    input wire [             `ALP_TIMER_W-1:0] cfg_t_dwell,
    input wire [`ALP_PAIRS*2*`ALP_FFE_X_W-1:0] ffe_x,
    input wire [  `ALP_PAIRS*2*`ALP_SYM_W-1:0] dec_sym,
    input wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0] eq_err,
    input wire [                `ALP_MU_W-1:0] kp,
    input wire [                `ALP_MU_W-1:0] ki,
    input wire                                 search_start,
    input wire                                 loop_run,
    input wire                                 loop_hold,
    input wire                                 held_load,
    input wire [  `ALP_PAIRS*`ALP_PHASE_W-1:0] held_phase,
    input wire [              `ALP_FREQ_W-1:0] held_freq
);

    wire                               search_done;
    wire [`ALP_PAIRS*`ALP_PHASE_W-1:0] phase_code;
    wire [            `ALP_FREQ_W-1:0] loop_freq;
    wire                               sat_event;

    // Slave mode throughout, so that code A is always the steered code
    alp_timing u_dut (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg_role_master(1'b0),
        .cfg_mode_100tx (cfg_mode_100tx),
        .cfg_t_dwell    (cfg_t_dwell),
        .ffe_x          (ffe_x),
        .dec_sym        (dec_sym),
        .eq_err         (eq_err),
        .kp             (kp),
        .ki             (ki),
        .search_start   (search_start),
        .loop_run       (loop_run),
        .loop_hold      (loop_hold),
        .det_mask       (det_mask),
        .energy_det     (energy_det),
        .held_load      (held_load),
        .held_phase     (held_phase),
        .held_freq      (held_freq),
        .search_done    (search_done),
        .phase_code     (phase_code),
        .loop_freq      (loop_freq),
        .sat_event      (sat_event)
    );

    reg                     started_reg = 1'b0;
    reg                     checked_reg = 1'b0;
    reg  [`ALP_PHASE_W-1:0] code_prev_reg;
    wire [`ALP_PHASE_W-1:0] code_a;
    wire [`ALP_PHASE_W-1:0] code_step;

    assign code_a    = phase_code[`ALP_PHASE_W-1:0];
    assign code_step = code_a - code_prev_reg;

    // Start in reset
    always @(*) begin
        if (!started_reg) assume (!rst_n);
    end

    // Check each clock that follows a clock out of reset without a load
    always @(posedge clk) begin
        started_reg   <= 1'b1;
        code_prev_reg <= code_a;
        checked_reg   <= started_reg & rst_n & ~held_load;
    end

    // Code A moves at most one step per clock, modulo 128
    always @(*) begin
        if (checked_reg && rst_n) begin
            assert (code_step == 7'd0 || code_step == 7'd1 || code_step == 7'd127);
        end
    end

endmodule
