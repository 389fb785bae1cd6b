// Error times decision

module alp_timing_product #(
    parameter integer ERR_W = 8
) (
    input  wire [ERR_W-1:0] err,
    input  wire [      2:0] sym,
    input  wire             subtract,
    output wire [ERR_W+1:0] term,
    output wire             negated
);

    localparam integer TERM_W = ERR_W + 2;

    wire              one;
    wire              two;
    wire [TERM_W-1:0] magnitude;

    // Decode the decision; the codes -4, -3 and +3 never leave the slicer and count as zero
    assign one = (sym == 3'b001) | (sym == 3'b111);
    assign two = (sym == 3'b010) | (sym == 3'b110);

    // Select the error or twice the error
    assign magnitude = two ? {err[ERR_W-1], err, 1'b0} :
                       one ? {{2{err[ERR_W-1]}}, err} :
                             {TERM_W{1'b0}};

    // Invert for a negative product; the caller adds the one
    assign negated = sym[2] ^ subtract;
    assign term    = magnitude ^ {TERM_W{negated}};

endmodule
