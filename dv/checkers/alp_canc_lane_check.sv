// Canceller lane checker

module alp_canc_lane_check #(
    parameter int STATE_W = 16,
    parameter int HIGH_W  = 12
) (
    input logic                      clk,
    input logic signed [STATE_W-1:0] base,
    input logic signed [ HIGH_W-1:0] high_one,
    input logic signed [ HIGH_W-1:0] high_two,
    input logic                      one,
    input logic                      two,
    input logic                      neg,
    input logic signed [STATE_W-1:0] write_value
);

    longint whole;
    longint whole_q;
    longint base_q;
    longint move;
    logic   primed = 1'b0;

    // Whole state LSBs of the update before rounding, with the sign of the symbol
    assign whole = (one ? longint'(high_one) : two ? longint'(high_two) : 0) * (neg ? -1 : 1);

    // Hold the operands beside the write register they produce; the checker starts from
    // random state, so nothing is checked before its first edge
    always @(posedge clk) begin
        primed  <= 1'b1;
        whole_q <= whole;
        base_q  <= longint'(base);
    end

    assign move = longint'(write_value) - base_q;

    // Move the state in the direction of the update and by at most one LSB more, so that no
    // state wraps
    assert property (@(posedge clk) primed |-> ((whole_q > 0) ? (move >= 0) : (whole_q < 0) ? (move <= 0) : 1'b1))
    else $error("canc check: state moved by %0d against an update of %0d", move, whole_q);

    assert property (@(posedge clk) primed |-> (move <= ((whole_q < 0) ? -whole_q : whole_q) + 1) &&
                                              (move >= -(((whole_q < 0) ? -whole_q : whole_q) + 1)))
    else $error("canc check: state moved by %0d, more than an update of %0d allows", move, whole_q);

endmodule

bind alp_canc_lane alp_canc_lane_check #(
    .STATE_W(STATE_W),
    .HIGH_W (HIGH_W)
) u_canc_lane_check (
    .clk        (clk),
    .base       (base),
    .high_one   (high_one),
    .high_two   (high_two),
    .one        (one),
    .two        (two),
    .neg        (neg),
    .write_value(write_value)
);
