// Feed-forward equalizer

`include "alp_defines.vh"

module alp_ffe (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [2*`ALP_FFE_X_W-1:0]                     x,
    input  wire [2*`ALP_EQERR_W-1:0]                     eq_err,
    input  wire [`ALP_MU_W-1:0]                          mu,
    input  wire                                          adapt,
    input  wire                                          clear,
    input  wire [3:0]                                    cfg_cursor,
    input  wire [`ALP_FFE_C_W-1:0]                       cfg_init,
    input  wire [`ALP_GROUP_W-1:0]                       grp_phase,
    input  wire                                          op_sel,
    input  wire                                          op_snapshot,
    input  wire                                          op_preload,
    input  wire [`ALP_XFER_W-1:0]                        pre_data,
    output wire                                          cap_valid,
    output wire [`ALP_GROUP_W-1:0]                       cap_group,
    output wire [`ALP_XFER_W-1:0]                        cap_data,
    output wire [2*`ALP_EQ_W-1:0]                        y,
    output wire                                          sat_event
);

    // Interface stub: outputs held at zero until the unit body lands
    assign cap_valid = {($bits(cap_valid)){1'b0}};
    assign cap_group = {($bits(cap_group)){1'b0}};
    assign cap_data = {($bits(cap_data)){1'b0}};
    assign y = {($bits(y)){1'b0}};
    assign sat_event = {($bits(sat_event)){1'b0}};

endmodule
