// Rounding arithmetic right shift

module alp_afe_round_shift #(
    parameter integer WIDTH = 20
) (
    input  wire [WIDTH-1:0] value,
    input  wire [      3:0] shift,
    output wire [WIDTH-1:0] rounded
);

    wire [  WIDTH:0] half_shifted;
    wire [WIDTH-1:0] incremented;
    wire             unused_low_bit;

    // Shift by one less, add one and drop the last bit, which rounds half up
    assign half_shifted = $unsigned($signed({value, 1'b0}) >>> shift);
    assign {incremented, unused_low_bit} = half_shifted + {{WIDTH{1'b0}}, 1'b1};
    assign rounded = (shift == 4'd0) ? value : incremented;

endmodule
