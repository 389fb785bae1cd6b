// Signed clamp

module alp_afe_clamp #(
    parameter integer IN_W  = 18,
    parameter integer OUT_W = 6
) (
    input  wire [ IN_W-1:0] value,
    output wire [OUT_W-1:0] clamped,
    output wire             saturated
);

    wire [IN_W-OUT_W:0] top_bits;
    wire                sign;

    // Detect a value outside the output range
    assign top_bits  = value[IN_W-1:OUT_W-1];
    assign sign      = value[IN_W-1];
    assign saturated = ~((&top_bits) | ~(|top_bits));

    // Clamp to the most positive or most negative value
    assign clamped   = saturated ? {sign, {(OUT_W - 1) {~sign}}} : value[OUT_W-1:0];

endmodule
