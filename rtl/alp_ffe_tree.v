// FFE subfilter sum

module alp_ffe_tree #(
    parameter integer TAPS  = 6,
    parameter integer X_W   = 10,
    parameter integer C_W   = 14,
    parameter integer SUM_W = 26
) (
    input  wire [TAPS*X_W-1:0] samples,
    input  wire [TAPS*C_W-1:0] coefs,
    output wire [   SUM_W-1:0] sum
);

    // Radix-4 Booth digits of the sample, rows of the coefficient
    localparam integer DIGITS = (X_W + 1) / 2;
    localparam integer ROW_W = C_W + 1;
    localparam integer PAD_W = 2 * DIGITS + 1;
    localparam integer ROWS = TAPS * DIGITS;

    // Every row is stored with its sign bit inverted, which adds 2^(ROW_W-1) at its weight; the
    // constant takes that back, so no row needs sign extension.
    function [SUM_W-1:0] row_offsets;
        input integer rows_per_tap;
        integer tap;
        integer digit;
        reg [SUM_W-1:0] offset;
        begin
            offset = {SUM_W{1'b0}};
            for (tap = 0; tap < TAPS; tap = tap + 1) begin
                for (digit = 0; digit < rows_per_tap; digit = digit + 1) begin
                    if (ROW_W - 1 + 2 * digit < SUM_W) begin
                        offset = offset - ({{(SUM_W - 1) {1'b0}}, 1'b1} << (ROW_W - 1 + 2 * digit));
                    end
                end
            end
            row_offsets = offset;
        end
    endfunction

    localparam [SUM_W-1:0] OFFSET = row_offsets(DIGITS);

    wire [ROWS*SUM_W-1:0] rows;
    wire [TAPS*SUM_W-1:0] ones;

    genvar t;
    genvar d;
    generate
        for (t = 0; t < TAPS; t = t + 1) begin : g_tap
            wire [X_W-1:0] sample;
            wire [PAD_W-1:0] padded;
            wire [C_W-1:0] coef;
            wire [ROW_W-1:0] single;
            wire [ROW_W-1:0] double;
            wire [2*DIGITS-1:0] carries;

            assign sample = samples[t*X_W+:X_W];
            assign padded = {{(PAD_W - X_W - 1) {sample[X_W-1]}}, sample, 1'b0};
            assign coef   = coefs[t*C_W+:C_W];
            assign single = {coef[C_W-1], coef};
            assign double = {coef, 1'b0};

            for (d = 0; d < DIGITS; d = d + 1) begin : g_digit
                wire [          2:0] bits;
                wire                 negative;
                wire                 one;
                wire                 two;
                wire [    ROW_W-1:0] magnitude;
                wire [    ROW_W-1:0] signed_row;
                wire [    ROW_W-1:0] biased;
                wire [2*d+ROW_W-1:0] placed;

                // Select 0, c or 2c and invert for a negative digit
                assign bits            = padded[2*d+:3];
                assign negative        = bits[2];
                assign one             = bits[1] ^ bits[0];
                assign two             = (bits == 3'b100) | (bits == 3'b011);
                assign magnitude       = two ? double : (one ? single : {ROW_W{1'b0}});
                assign signed_row      = magnitude ^ {ROW_W{negative}};
                assign biased          = {~signed_row[ROW_W-1], signed_row[ROW_W-2:0]};

                // Keep the negation's one for the tap's carry word
                assign carries[2*d+:2] = {1'b0, negative};

                if (d == 0) begin : g_low
                    assign placed = biased;
                end else begin : g_high
                    assign placed = {biased, {(2 * d) {1'b0}}};
                end

                if (2 * d + ROW_W >= SUM_W) begin : g_cut
                    assign rows[(t*DIGITS+d)*SUM_W+:SUM_W] = placed[SUM_W-1:0];
                end else begin : g_wide
                    assign rows[(t*DIGITS+d)*SUM_W+:SUM_W] = {{(SUM_W - 2 * d - ROW_W) {1'b0}}, placed};
                end
            end

            assign ones[t*SUM_W+:SUM_W] = {{(SUM_W - 2 * DIGITS) {1'b0}}, carries};
        end
    endgenerate

    // Add all rows in one tree
    reg [SUM_W-1:0] total;
    integer r;

    always @(*) begin
        total = OFFSET;
        for (r = 0; r < ROWS; r = r + 1) begin
            total = total + rows[r*SUM_W+:SUM_W];
        end
        for (r = 0; r < TAPS; r = r + 1) begin
            total = total + ones[r*SUM_W+:SUM_W];
        end
    end

    assign sum = total;

endmodule
