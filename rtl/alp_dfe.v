// Decision-feedback equalizer and slicer

`include "alp_defines.vh"

module alp_dfe #(
    parameter integer BUILD_T = 0
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [2*`ALP_EQ_W-1:0]                        y,
    input  wire [`ALP_MU_W-1:0]                          mu,
    input  wire                                          adapt,
    input  wire                                          clear,
    input  wire                                          cfg_mode_100tx,
    input  wire [`ALP_GROUP_W-1:0]                       grp_phase,
    input  wire                                          op_sel,
    input  wire                                          op_snapshot,
    input  wire                                          op_preload,
    input  wire [`ALP_XFER_W-1:0]                        pre_data,
    output wire                                          cap_valid,
    output wire [`ALP_GROUP_W-1:0]                       cap_group,
    output wire [`ALP_XFER_W-1:0]                        cap_data,
    output wire [2*`ALP_SYM_W-1:0]                       dec_sym,
    output wire [2*`ALP_SOFT_W-1:0]                      dec_soft,
    output wire [2*`ALP_EQERR_W-1:0]                     eq_err,
    output wire                                          sat_event
);

    // Interface stub: outputs held at zero until the unit body lands
    assign cap_valid = {($bits(cap_valid)){1'b0}};
    assign cap_group = {($bits(cap_group)){1'b0}};
    assign cap_data = {($bits(cap_data)){1'b0}};
    assign dec_sym = {($bits(dec_sym)){1'b0}};
    assign dec_soft = {($bits(dec_soft)){1'b0}};
    assign eq_err = {($bits(eq_err)){1'b0}};
    assign sat_event = {($bits(sat_event)){1'b0}};

endmodule
