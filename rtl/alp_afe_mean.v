// Running mean of a level

module alp_afe_mean #(
    parameter integer LEVEL_W = 13,
    parameter integer FRAC_W  = 4
) (
    input  wire [LEVEL_W+FRAC_W-1:0] mean,
    input  wire [       LEVEL_W-1:0] level,
    input  wire [               3:0] shift,
    output wire [LEVEL_W+FRAC_W-1:0] updated
);

    localparam integer MEAN_W = LEVEL_W + FRAC_W;

    wire [  MEAN_W:0] difference;
    wire [MEAN_W-1:0] step;
    wire              unused_step_sign;

    // Move a 2^-shift part of the way to the new level
    assign difference = {1'b0, level, {FRAC_W{1'b0}}} - {1'b0, mean};

    alp_afe_round_shift #(
        .WIDTH(MEAN_W + 1)
    ) u_round (
        .value  (difference),
        .shift  (shift),
        .rounded({unused_step_sign, step})
    );

    // The sum lies between the old mean and the new level, so it cannot overflow
    assign updated = mean + step;

endmodule
