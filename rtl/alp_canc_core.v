// Canceller core

`include "alp_defines.vh"

module alp_canc_core #(
    parameter integer TAPS       = 96,
    parameter integer SEG_TAPS   = 8,
    parameter integer SEGS       = TAPS / SEG_TAPS,
    // Used bits per segment, 8 bits per segment with segment 0 lowest
    parameter         SEG_WIDTHS = {12{8'd10}},
    parameter integer CHUNK_SEGS = 12,
    // State bits below the used LSB that the filter reads as well, 0 or 1
    parameter integer FINE       = 0,
    parameter integer STATE_W    = 16,
    parameter integer STEP_W     = 21,
    parameter integer STEP_SHIFT = 14,
    parameter integer SUM_W      = 20
) (
    input  wire                                      clk,
    input  wire [                   `ALP_LINE_W-1:0] line,
    input  wire [             high_offset(SEGS)-1:0] high_one,
    input  wire [             high_offset(SEGS)-1:0] high_two,
    input  wire [                          SEGS-1:0] round_one,
    input  wire [                          SEGS-1:0] round_two,
    input  wire [                  `ALP_GROUP_W-1:0] grp_next,
    input  wire                                      adapt,
    input  wire                                      clear,
    input  wire                                      preload,
    input  wire                                      bank_hold,
    input  wire                                      lane_hold,
    input  wire [(TAPS/`ALP_GROUPS)*`ALP_COEF_W-1:0] pre_data,
    output wire [    (TAPS/`ALP_GROUPS)*STATE_W-1:0] write_data,
    output wire [                         SUM_W-1:0] sum_even,
    output wire [                         SUM_W-1:0] sum_odd,
    output wire                                      coef_saturated
);

    localparam integer LANES = TAPS / `ALP_GROUPS;
    localparam integer SELECT_LANES = 4;
    localparam integer SELECTS = (LANES + SELECT_LANES - 1) / SELECT_LANES;
    localparam integer CHUNKS = SEGS / CHUNK_SEGS;
    localparam integer CHUNK_TAPS = CHUNK_SEGS * SEG_TAPS;
    localparam integer COUNT_W = $clog2(TAPS);
    localparam integer COUNT_TREE_W = 1 + $clog2(TAPS - 1);
    localparam integer CORR_W = COUNT_W + 2;
    localparam integer CHUNK_LEVELS_W = $clog2(CHUNK_TAPS);
    localparam [7:0] CORR_W8 = CORR_W[7:0];
    localparam [7:0] FINE_W8 = FINE[7:0];
    localparam [7:0] CHUNK_LEVELS = CHUNK_LEVELS_W[7:0];

    // Line position of the symbol aligned with the error in lane 0 of groups 0 and 1: the
    // estimate path, the error return and the error register, two symbols per clock
    localparam integer ALIGN_POS = 1 + 2 * (`ALP_CANC_LAT + `ALP_CANC_ERR_LAT + 1);
    localparam integer POSITIONS = TAPS + ALIGN_POS - 1;

    // Used bits of tap k
    function integer tap_w;
        input integer tap;
        begin
            tap_w = $signed({24'd0, SEG_WIDTHS[8*(tap/SEG_TAPS)+:8]});
        end
    endfunction

    // Whole-LSB bits of twice the step in segment s, at most twice the state range
    function integer high_w;
        input integer s;
        begin
            high_w = STEP_W + 1 + STATE_W - STEP_SHIFT - $signed({24'd0, SEG_WIDTHS[8*s+:8]});
            if (high_w > STATE_W + 1) begin
                high_w = STATE_W + 1;
            end
        end
    endfunction

    // Bits of the whole parts of the segments below s
    function integer high_offset;
        input integer s;
        integer i;
        begin
            high_offset = 0;
            for (i = 0; i < s; i = i + 1) begin
                high_offset = high_offset + high_w(i);
            end
        end
    endfunction

    // Row widths of one chunk, 8 bits per row
    function [8*CHUNK_TAPS-1:0] row_widths;
        input integer chunk;
        integer j;
        begin
            row_widths = {(8 * CHUNK_TAPS) {1'b0}};
            for (j = 0; j < CHUNK_TAPS; j = j + 1) begin
                row_widths[8*j+:8] = SEG_WIDTHS[8*((chunk*CHUNK_TAPS+j)/SEG_TAPS)+:8] + 8'd1 + FINE_W8;
            end
        end
    endfunction

    // Bits of the rows of the taps below a tap, packed without gaps
    function integer row_offset;
        input integer tap;
        integer j;
        begin
            row_offset = 0;
            for (j = 0; j < tap; j = j + 1) begin
                row_offset = row_offset + tap_w(j) + 1 + FINE;
            end
        end
    endfunction

    // Width of a chunk sum: its widest row, one bit more per tree level
    function integer chunk_w;
        input integer chunk;
        begin
            chunk_w = $signed({24'd0, chunk_w8(chunk)});
        end
    endfunction

    // Chunk widths for the second-stage tree, with the correction as the last term
    function [8*(CHUNKS+1)-1:0] part_widths;
        input integer chunks;
        integer j;
        begin
            part_widths = {(8 * (CHUNKS + 1)) {1'b0}};
            part_widths[8*chunks+:8] = CORR_W8;
            for (j = 0; j < chunks; j = j + 1) begin
                part_widths[8*j+:8] = chunk_w8(j);
            end
        end
    endfunction

    // Width of a chunk sum as a table entry
    function [7:0] chunk_w8;
        input integer chunk;
        integer j;
        begin
            chunk_w8 = 8'd0;
            for (j = 0; j < CHUNK_TAPS; j = j + 1) begin
                if (SEG_WIDTHS[8*((chunk*CHUNK_TAPS+j)/SEG_TAPS)+:8] + 8'd1 + FINE_W8 > chunk_w8) begin
                    chunk_w8 = SEG_WIDTHS[8*((chunk*CHUNK_TAPS+j)/SEG_TAPS)+:8] + 8'd1 + FINE_W8;
                end
            end
            chunk_w8 = chunk_w8 + CHUNK_LEVELS;
        end
    endfunction

    // Bits of the chunk sums below a chunk
    function integer part_offset;
        input integer chunk;
        integer j;
        begin
            part_offset = 0;
            for (j = 0; j < chunk; j = j + 1) begin
                part_offset = part_offset + chunk_w(j);
            end
        end
    endfunction

    localparam integer ROWS_W = row_offset(TAPS);
    localparam integer PARTS_W = part_offset(CHUNKS) + CORR_W;
    localparam [CORR_W-1:0] ROUND = FINE[CORR_W-1:0];

    wire [       TAPS*STATE_W-1:0] coef;
    wire [          POSITIONS-1:0] sym_one;
    wire [          POSITIONS-1:0] sym_two;
    wire [          POSITIONS-1:0] sym_neg;
    wire [             ROWS_W-1:0] row_even;
    wire [             ROWS_W-1:0] row_odd;
    wire [            PARTS_W-1:0] part_even;
    wire [            PARTS_W-1:0] part_odd;
    wire [               TAPS-2:0] neg_terms;
    wire [       COUNT_TREE_W-1:0] neg_sum;
    wire [              LANES-1:0] lane_saturated;
    wire                           bank_write;
    wire [SELECTS*`ALP_GROUPS-1:0] read_select;
    wire [            SELECTS-1:0] preload_on;
    wire [       `ALP_GROUP_W-1:0] grp_phase;

    reg  [       `ALP_GROUP_W-1:0] grp_phase_reg;

    genvar k;
    genvar l;
    genvar c;

    // Decode line symbols from their bits alone. alp_tx never sends the codes 011, 100 and 101,
    // which therefore read as +1, 0 and -1.
    generate
        for (k = 0; k < POSITIONS; k = k + 1) begin : g_decode
            wire [`ALP_SYM_W-1:0] sym;

            assign sym = line[k*`ALP_SYM_W+:`ALP_SYM_W];
            assign sym_one[k] = sym[0];
            assign sym_two[k] = sym[1] && !sym[0];
            assign sym_neg[k] = sym[2];
        end
    endgenerate

    // Keep a copy of the update slot for this core's lanes and bank
    always @(posedge clk) begin
        grp_phase_reg <= grp_next;
    end

    assign grp_phase = grp_phase_reg;

    // Coefficient bank
    assign bank_write = !bank_hold && (preload || clear || adapt);

    alp_coef_bank #(
        .TAPS (TAPS),
        .WIDTH(STATE_W)
    ) u_bank (
        .clk(clk),
        .test_enable(1'b0),
        .group_write({
            bank_write && (grp_phase == 2'd3),
            bank_write && (grp_phase == 2'd2),
            bank_write && (grp_phase == 2'd1),
            bank_write && (grp_phase == 2'd0)
        }),
        .write_data(write_data),
        .coef(coef)
    );

    // Decode the slot once for every few lanes, so that no select net fans out to all of them
    generate
        for (l = 0; l < SELECTS; l = l + 1) begin : g_select
            alp_canc_select u_select (
                .grp_phase  (grp_phase),
                .preload    (preload),
                .clear      (clear),
                .lane_hold  (lane_hold),
                .read_select(read_select[l*`ALP_GROUPS+:`ALP_GROUPS]),
                .preload_on (preload_on[l])
            );
        end
    endgenerate

    // Update lanes
    generate
        for (l = 0; l < LANES; l = l + 1) begin : g_lane
            localparam integer POS_LOW = 4 * l + ALIGN_POS;
            localparam integer POS_HIGH = POS_LOW + 2;

            localparam integer SEGMENT = 4 * l / SEG_TAPS;
            localparam integer HIGH_W = high_w(SEGMENT);
            localparam integer HIGH_AT = high_offset(SEGMENT);

            alp_canc_lane #(
                .STATE_W(STATE_W),
                .HIGH_W (HIGH_W)
            ) u_lane (
                .clk        (clk),
                .read_select(read_select[(l/SELECT_LANES)*`ALP_GROUPS+:`ALP_GROUPS]),
                .preload_on (preload_on[l/SELECT_LANES]),
                .half       (grp_phase[1]),
                .coef_group (coef[4*l*STATE_W+:4*STATE_W]),
                .sym_one    ({sym_one[POS_HIGH], sym_one[POS_LOW]}),
                .sym_two    ({sym_two[POS_HIGH], sym_two[POS_LOW]}),
                .sym_neg    ({sym_neg[POS_HIGH], sym_neg[POS_LOW]}),
                .high_one   (high_one[HIGH_AT+:HIGH_W]),
                .high_two   (high_two[HIGH_AT+:HIGH_W]),
                .round_one  (round_one[SEGMENT]),
                .round_two  (round_two[SEGMENT]),
                .pre_word   (pre_data[l*`ALP_COEF_W+:STATE_W]),
                .write_value(write_data[l*STATE_W+:STATE_W]),
                .saturated  (lane_saturated[l])
            );
        end
    endgenerate

    assign coef_saturated = bank_write && (|lane_saturated);

    // Form product rows from the top bits of each state: tap k meets position k + 1 for the
    // even output and k for the odd
    generate
        for (k = 0; k < TAPS; k = k + 1) begin : g_row
            localparam integer USE_W = tap_w(k) + FINE;
            localparam integer ROW_W = USE_W + 1;
            localparam integer ROW_AT = row_offset(k);

            wire [USE_W-1:0] used;
            wire [ROW_W-1:0] single;
            wire [ROW_W-1:0] twice;
            wire [ROW_W-1:0] pick_even;
            wire [ROW_W-1:0] pick_odd;

            assign used = coef[k*STATE_W+STATE_W-USE_W+:USE_W];
            assign single = {used[USE_W-1], used};
            assign twice = {used, 1'b0};
            assign pick_even = sym_one[k+1] ? single : sym_two[k+1] ? twice : {ROW_W{1'b0}};
            assign pick_odd = sym_one[k] ? single : sym_two[k] ? twice : {ROW_W{1'b0}};
            assign row_even[ROW_AT+:ROW_W] = pick_even ^ {ROW_W{sym_neg[k+1]}};
            assign row_odd[ROW_AT+:ROW_W] = pick_odd ^ {ROW_W{sym_neg[k]}};
        end
    endgenerate

    // Sum the rows of each chunk
    generate
        for (c = 0; c < CHUNKS; c = c + 1) begin : g_chunk
            localparam integer FIRST = row_offset(c * CHUNK_TAPS);
            localparam integer BITS = row_offset((c + 1) * CHUNK_TAPS) - FIRST;
            localparam integer PART_W = chunk_w(c);
            localparam integer PART_AT = part_offset(c);

            alp_sum_tree #(
                .TERMS      (CHUNK_TAPS),
                .IN_W       (1),
                .OUT_W      (PART_W),
                .TERM_WIDTHS(row_widths(c))
            ) u_even (
                .terms(row_even[FIRST+:BITS]),
                .sum  (part_even[PART_AT+:PART_W])
            );

            alp_sum_tree #(
                .TERMS      (CHUNK_TAPS),
                .IN_W       (1),
                .OUT_W      (PART_W),
                .TERM_WIDTHS(row_widths(c))
            ) u_odd (
                .terms(row_odd[FIRST+:BITS]),
                .sum  (part_odd[PART_AT+:PART_W])
            );

        end
    endgenerate

    // Count inverted rows shared by both outputs
    generate
        for (k = 1; k < TAPS; k = k + 1) begin : g_neg
            assign neg_terms[k-1] = sym_neg[k];
        end
    endgenerate

    alp_sum_tree #(
        .TERMS (TAPS - 1),
        .IN_W  (1),
        .OUT_W (COUNT_TREE_W),
        .SIGNED(0)
    ) u_neg_count (
        .terms(neg_terms),
        .sum  (neg_sum)
    );

    // Collect the +1 of every inverted row into one correction per output, with half an output LSB
    // when the sum carries a fine bit, so that dropping it rounds to nearest
    assign part_even[PARTS_W-1-:CORR_W] = {1'b0, neg_sum} + {{(CORR_W - 1) {1'b0}}, sym_neg[TAPS]} + ROUND;
    assign part_odd[PARTS_W-1-:CORR_W]  = {1'b0, neg_sum} + {{(CORR_W - 1) {1'b0}}, sym_neg[0]} + ROUND;

    // Add the chunks and the correction
    alp_sum_tree #(
        .TERMS      (CHUNKS + 1),
        .IN_W       (1),
        .OUT_W      (SUM_W),
        .TERM_WIDTHS(part_widths(CHUNKS))
    ) u_sum_even (
        .terms(part_even),
        .sum  (sum_even)
    );

    alp_sum_tree #(
        .TERMS      (CHUNKS + 1),
        .IN_W       (1),
        .OUT_W      (SUM_W),
        .TERM_WIDTHS(part_widths(CHUNKS))
    ) u_sum_odd (
        .terms(part_odd),
        .sum  (sum_odd)
    );

endmodule
