// Fine-gain step arithmetic

module alp_afe_fine #(
    parameter integer MULT_W = 9
) (
    input  wire [MULT_W+1:0] acc,
    input  wire [MULT_W-1:0] mult,
    input  wire              ratio_bit,
    input  wire              last_bit,
    input  wire              octave,
    input  wire              shift,
    input  wire              raise,
    output wire [MULT_W+1:0] acc_next,
    output wire [MULT_W-1:0] rounded,
    output wire              saturated
);

    localparam integer ACC_W = MULT_W + 2;
    localparam [ACC_W-1:0] ACC_ONE = {2'b01, {MULT_W{1'b0}}};
    localparam [ACC_W-1:0] ACC_HALF = {1'b0, 1'b1, {MULT_W{1'b0}}} >> 1;

    wire [ACC_W-1:0] sum;
    wire [ACC_W-1:0] product_next;
    wire [ACC_W-1:0] octave_next;
    wire [  ACC_W:0] rounding;
    wire [      2:0] unused_rounding_bits;

    // Add one ratio bit's multiple of the gain, least significant bit first
    assign sum = acc + (ratio_bit ? {1'b0, mult, 1'b0} : {ACC_W{1'b0}});
    assign product_next = last_bit ? sum : {1'b0, sum[ACC_W-1:1]};

    // Double with saturation at 1.0, or halve
    assign saturated = octave & shift & raise & (acc > ACC_HALF);
    assign octave_next = !shift ? acc : !raise ? {1'b0, acc[ACC_W-1:1]} : saturated ? ACC_ONE : {acc[ACC_W-2:0], 1'b0};

    assign acc_next = octave ? octave_next : product_next;

    // Drop the half bit, rounding half up
    assign rounding = {1'b0, acc} + 1'b1;
    assign {unused_rounding_bits[2:1], rounded, unused_rounding_bits[0]} = rounding;

endmodule
