// Converter control and subtraction point

`include "alp_defines.vh"

module alp_afe_ctl #(
    parameter integer BUILD_T = 0
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [2*`ALP_ADC_W-1:0]                       adc_sample,
    input  wire [2*`ALP_DAC_W-1:0]                       dac_code,
    input  wire [2*`ALP_CANC_W-1:0]                      ec_est,
    input  wire [2*`ALP_CANC_W-1:0]                      next_est,
    input  wire [2*`ALP_SYM_W-1:0]                       dec_sym,
    input  wire [2*`ALP_EQERR_W-1:0]                     eq_err,
    input  wire [`ALP_MU_W-1:0]                          agc_mu,
    input  wire [`ALP_MU_W-1:0]                          blw_mu,
    input  wire                                          agc_clear,
    input  wire                                          agc_meas_echo,
    input  wire                                          agc_meas_far,
    input  wire                                          agc_set,
    input  wire                                          fine_run,
    input  wire                                          blw_run,
    input  wire                                          held_load,
    input  wire [`ALP_PGA_W-1:0]                         held_pga,
    input  wire [`ALP_FINE_W-1:0]                        held_fine,
    input  wire                                          cfg_loopback,
    input  wire                                          cfg_mode_100tx,
    input  wire [3:0]                                    cfg_err_shift,
    input  wire [15:0]                                   cfg_agc_target,
    input  wire                                          cfg_pga_manual_en,
    input  wire [`ALP_PGA_W-1:0]                         cfg_pga_manual,
    output wire [2*`ALP_CERR_W-1:0]                      canc_err,
    output wire [2*`ALP_ADC_W-1:0]                       rx_dc,
    output wire [2*`ALP_FFE_X_W-1:0]                     ffe_x,
    output wire [`ALP_PGA_W-1:0]                         pga_code,
    output wire [`ALP_FINE_W-1:0]                        fine_gain,
    output wire [1:0]                                    clip_inc,
    output wire                                          agc_settled,
    output wire                                          sat_event
);

    // Interface stub: outputs held at zero until the unit body lands
    assign canc_err = {($bits(canc_err)){1'b0}};
    assign rx_dc = {($bits(rx_dc)){1'b0}};
    assign ffe_x = {($bits(ffe_x)){1'b0}};
    assign pga_code = {($bits(pga_code)){1'b0}};
    assign fine_gain = {($bits(fine_gain)){1'b0}};
    assign clip_inc = {($bits(clip_inc)){1'b0}};
    assign agc_settled = {($bits(agc_settled)){1'b0}};
    assign sat_event = {($bits(sat_event)){1'b0}};

endmodule
