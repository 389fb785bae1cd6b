// NEXT cancellers of one pair

`include "alp_defines.vh"

module alp_next (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire [3*`ALP_LINE_W-1:0]                      tx_lines,
    input  wire [2*`ALP_CERR_W-1:0]                      canc_err,
    input  wire [`ALP_MU_W-1:0]                          mu,
    input  wire                                          adapt,
    input  wire                                          canc_off,
    input  wire [2:0]                                    clear,
    input  wire [`ALP_GROUP_W-1:0]                       grp_phase,
    input  wire [2:0]                                    op_sel,
    input  wire                                          op_snapshot,
    input  wire                                          op_preload,
    input  wire [`ALP_XFER_W-1:0]                        pre_data,
    output wire                                          cap_valid,
    output wire [`ALP_GROUP_W-1:0]                       cap_group,
    output wire [`ALP_XFER_W-1:0]                        cap_data,
    output wire [2*`ALP_CANC_W-1:0]                      est,
    output wire                                          sat_event
);

    // Interface stub: outputs held at zero until the unit body lands
    assign cap_valid = {($bits(cap_valid)){1'b0}};
    assign cap_group = {($bits(cap_group)){1'b0}};
    assign cap_data = {($bits(cap_data)){1'b0}};
    assign est = {($bits(est)){1'b0}};
    assign sat_event = {($bits(sat_event)){1'b0}};

endmodule
