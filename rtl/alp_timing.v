// Timing recovery

`include "alp_defines.vh"

module alp_timing (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          cfg_role_master,
    input  wire                                          cfg_mode_100tx,
    input  wire [1:0]                                    cfg_rx_pair,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_dwell,
    input  wire [`ALP_PAIRS*2*`ALP_FFE_X_W-1:0]          ffe_x,
    input  wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]            dec_sym,
    input  wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0]          eq_err,
    input  wire [`ALP_MU_W-1:0]                          kp,
    input  wire [`ALP_MU_W-1:0]                          ki,
    input  wire                                          search_start,
    input  wire                                          loop_run,
    input  wire                                          loop_hold,
    input  wire                                          held_load,
    input  wire [`ALP_PAIRS*`ALP_PHASE_W-1:0]            held_phase,
    input  wire [`ALP_FREQ_W-1:0]                        held_freq,
    output wire                                          search_done,
    output wire [`ALP_PAIRS*`ALP_PHASE_W-1:0]            phase_code,
    output wire [`ALP_FREQ_W-1:0]                        loop_freq,
    output wire                                          sat_event
);

    // Interface stub: outputs held at zero until the unit body lands
    assign search_done = {($bits(search_done)){1'b0}};
    assign phase_code = {($bits(phase_code)){1'b0}};
    assign loop_freq = {($bits(loop_freq)){1'b0}};
    assign sat_event = {($bits(sat_event)){1'b0}};

endmodule
