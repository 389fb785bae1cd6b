// Canceller unit checker

module alp_canc_unit_check #(
    parameter int SELECTS = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     canc_off,
    input logic [      SELECTS-1:0] op_sel,
    input logic                     op_snapshot,
    input logic                     op_preload,
    input logic                     cap_valid,
    input logic [              1:0] cap_group,
    input logic [  `ALP_XFER_W-1:0] cap_data,
    input logic [2*`ALP_CANC_W-1:0] est
);

    // Keep the capture bus at zero when it carries nothing
    assert property (@(posedge clk) disable iff (!rst_n) !cap_valid |-> (cap_group == '0) && (cap_data == '0))
    else $error("canc check: capture bus not zero while cap_valid is low");

    // Select at most one bank of the unit
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(op_sel))
    else $error("canc check: more than one bank selected");

    // Never snapshot and preload in the same clock
    assert property (@(posedge clk) disable iff (!rst_n) !(op_snapshot && op_preload))
    else $error("canc check: snapshot and preload together");

    // Hold the estimate at zero after canc_off
    assert property (@(posedge clk) disable iff (!rst_n) canc_off |=> (est == '0))
    else $error("canc check: estimate not zero after canc_off");

endmodule

bind alp_ec alp_canc_unit_check #(
    .SELECTS(1)
) u_canc_unit_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .canc_off   (canc_off),
    .op_sel     (op_sel),
    .op_snapshot(op_snapshot),
    .op_preload (op_preload),
    .cap_valid  (cap_valid),
    .cap_group  (cap_group),
    .cap_data   (cap_data),
    .est        (est)
);

bind alp_next alp_canc_unit_check #(
    .SELECTS(3)
) u_canc_unit_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .canc_off   (canc_off),
    .op_sel     (op_sel),
    .op_snapshot(op_snapshot),
    .op_preload (op_preload),
    .cap_valid  (cap_valid),
    .cap_group  (cap_group),
    .cap_data   (cap_data),
    .est        (est)
);
