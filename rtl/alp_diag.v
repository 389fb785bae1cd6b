// Link diagnostics

`include "alp_defines.vh"

module alp_diag (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [`ALP_PAIRS*2*`ALP_ADC_W-1:0]            rx_dc,
    input  wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0]          eq_err,
    input  wire [15:0]                                   cfg_ed_hi,
    input  wire [15:0]                                   cfg_ed_lo,
    input  wire [`ALP_SNR_W-1:0]                         cfg_snr_req,
    input  wire [`ALP_SHADOW_ADDR_W-1:0]                 cfg_diag_start_tap,
    input  wire [15:0]                                   cfg_diag_thresh,
    output wire [`ALP_PAIRS*`ALP_MSE_W-1:0]              mse,
    output wire                                          mse_valid,
    output wire [`ALP_PAIRS*`ALP_SNR_W-1:0]              snr,
    output wire [`ALP_PAIRS*`ALP_SNR_W-1:0]              snr_margin,
    output wire [`ALP_PAIRS-1:0]                         energy_det,
    input  wire                                          scan_start,
    output wire [`ALP_SHADOW_ADDR_W-1:0]                 scan_addr,
    input  wire [`ALP_COEF_W-1:0]                        scan_data,
    output wire                                          scan_busy,
    output wire                                          scan_done,
    output wire                                          fault_found,
    output wire [7:0]                                    fault_tap,
    output wire                                          fault_short,
    output wire [15:0]                                   fault_amp
);

    // Interface stub: outputs held at zero until the unit body lands
    assign mse = {($bits(mse)){1'b0}};
    assign mse_valid = {($bits(mse_valid)){1'b0}};
    assign snr = {($bits(snr)){1'b0}};
    assign snr_margin = {($bits(snr_margin)){1'b0}};
    assign energy_det = {($bits(energy_det)){1'b0}};
    assign scan_addr = {($bits(scan_addr)){1'b0}};
    assign scan_busy = {($bits(scan_busy)){1'b0}};
    assign scan_done = {($bits(scan_done)){1'b0}};
    assign fault_found = {($bits(fault_found)){1'b0}};
    assign fault_tap = {($bits(fault_tap)){1'b0}};
    assign fault_short = {($bits(fault_short)){1'b0}};
    assign fault_amp = {($bits(fault_amp)){1'b0}};

endmodule
