// Saturating signed adder

module alp_sat_add #(
    parameter integer A_W   = 16,
    parameter integer B_W   = 16,
    parameter integer OUT_W = 16
) (
    input  wire signed [A_W-1:0]   a,
    input  wire signed [B_W-1:0]   b,
    output wire signed [OUT_W-1:0] sum,
    output wire                    saturated
);

    localparam integer FULL_W = ((A_W > B_W) ? A_W : B_W) + 1;

    wire signed [FULL_W-1:0] full_sum;
    wire                     over;
    wire                     under;

    // Sign-extend both operands to the full width
    assign full_sum = $signed({{(FULL_W-A_W){a[A_W-1]}}, a}) + $signed({{(FULL_W-B_W){b[B_W-1]}}, b});

    // Clamp to the output range
    generate
        if (FULL_W > OUT_W) begin : g_clamp
            wire signed [FULL_W-1:0] max_value;
            wire signed [FULL_W-1:0] min_value;

            assign max_value = $signed({{(FULL_W-OUT_W+1){1'b0}}, {(OUT_W-1){1'b1}}});
            assign min_value = $signed({{(FULL_W-OUT_W+1){1'b1}}, {(OUT_W-1){1'b0}}});
            assign over      = (full_sum > max_value);
            assign under     = (full_sum < min_value);
            assign sum       = over  ? $signed(max_value[OUT_W-1:0]) :
                               under ? $signed(min_value[OUT_W-1:0]) :
                                       $signed(full_sum[OUT_W-1:0]);
        end else begin : g_wide
            assign over  = 1'b0;
            assign under = 1'b0;
            assign sum   = {{(OUT_W-FULL_W){full_sum[FULL_W-1]}}, full_sum};
        end
    endgenerate

    assign saturated = over | under;

endmodule
