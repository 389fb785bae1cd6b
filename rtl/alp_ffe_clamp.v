// Signed clamp

module alp_ffe_clamp #(
    parameter integer IN_W  = 16,
    parameter integer OUT_W = 12
) (
    input  wire [ IN_W-1:0] value,
    output wire [OUT_W-1:0] clamped,
    output wire             saturated
);

    wire sign;
    wire fits;

    // Compare the dropped bits with the sign
    assign sign      = value[IN_W-1];
    assign fits      = (value[IN_W-1:OUT_W-1] == {(IN_W - OUT_W + 1) {sign}});
    assign saturated = ~fits;
    assign clamped   = fits ? value[OUT_W-1:0] : {sign, {(OUT_W - 1) {~sign}}};

endmodule
