// Running mean of a power

module alp_afe_mean #(
    parameter integer SQUARE_W = 19,
    parameter integer FRAC_W   = 6
) (
    input  wire [SQUARE_W+FRAC_W-1:0] power,
    input  wire [       SQUARE_W-1:0] square,
    input  wire [                3:0] shift,
    output wire [SQUARE_W+FRAC_W-1:0] updated
);

    localparam integer POWER_W = SQUARE_W + FRAC_W;

    wire [  POWER_W:0] difference;
    wire [POWER_W-1:0] step;
    wire               unused_step_sign;

    // Move a 2^-shift part of the way to the new square
    assign difference = {1'b0, square, {FRAC_W{1'b0}}} - {1'b0, power};

    alp_afe_round_shift #(
        .WIDTH(POWER_W + 1)
    ) u_round (
        .value  (difference),
        .shift  (shift),
        .rounded({unused_step_sign, step})
    );

    // The sum lies between the old power and the new square, so it cannot overflow
    assign updated = power + step;

endmodule
