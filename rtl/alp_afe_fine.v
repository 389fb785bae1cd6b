// Fine-gain adaptation step

module alp_afe_fine #(
    parameter integer ACC_W    = 20,
    parameter integer SQUARE_W = 19,
    parameter integer TARGET_W = 16
) (
    input  wire [   ACC_W-1:0] fine_acc,
    input  wire [SQUARE_W-1:0] square,
    input  wire [TARGET_W-1:0] target,
    input  wire [         3:0] shift,
    output wire [   ACC_W-1:0] updated,
    output wire                saturated
);

    localparam integer ERROR_W = SQUARE_W + 1;
    localparam integer SUM_W = ACC_W + 2;

    wire [ERROR_W-1:0] error;
    wire [ERROR_W-1:0] step;
    wire [  SUM_W-1:0] sum;
    wire               under;
    wire               over;

    // Form the power error
    assign error = {{(ERROR_W - TARGET_W) {1'b0}}, target} - {1'b0, square};

    alp_afe_round_shift #(
        .WIDTH(ERROR_W)
    ) u_round (
        .value  (error),
        .shift  (shift),
        .rounded(step)
    );

    // Add and clamp to the unsigned range
    assign sum = {2'b00, fine_acc} + {{(SUM_W - ERROR_W) {step[ERROR_W-1]}}, step};
    assign under = sum[SUM_W-1];
    assign over = ~under & sum[SUM_W-2];

    assign updated = under ? {ACC_W{1'b0}} : over ? {ACC_W{1'b1}} : sum[ACC_W-1:0];
    assign saturated = under | over;

endmodule
