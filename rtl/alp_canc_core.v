// Canceller core

`include "alp_defines.vh"

module alp_canc_core #(
    parameter integer TAPS       = 96,
    parameter integer USE_W      = 10,
    parameter integer HEAD_TAPS  = 0,
    parameter integer HEAD_USE_W = 14,
    parameter integer STATE_W    = 16,
    parameter integer CHUNKS     = 4,
    parameter integer LANE_BASE  = 0,
    parameter integer STEP_W     = 21,
    parameter integer FRAC_W     = 10,
    parameter integer LFSR_W     = 17
) (
    input  wire                                                                  clk,
    input  wire [                                               `ALP_LINE_W-1:0] line,
    input  wire [                                                    STEP_W-1:0] step,
    input  wire [                                                    LFSR_W-1:0] lfsr,
    input  wire [                                              `ALP_GROUP_W-1:0] grp_phase,
    input  wire                                                                  adapt,
    input  wire                                                                  clear,
    input  wire                                                                  preload,
    input  wire                                                                  bank_hold,
    input  wire [                            (TAPS/`ALP_GROUPS)*`ALP_COEF_W-1:0] pre_data,
    output wire [                                (TAPS/`ALP_GROUPS)*STATE_W-1:0] write_data,
    output wire [          CHUNKS*(USE_W+1+$clog2((TAPS-HEAD_TAPS)/CHUNKS))-1:0] partial_even,
    output wire [          CHUNKS*(USE_W+1+$clog2((TAPS-HEAD_TAPS)/CHUNKS))-1:0] partial_odd,
    output wire [((HEAD_TAPS > 0) ? HEAD_USE_W + 1 + $clog2(HEAD_TAPS) : 1)-1:0] head_even,
    output wire [((HEAD_TAPS > 0) ? HEAD_USE_W + 1 + $clog2(HEAD_TAPS) : 1)-1:0] head_odd,
    output wire [                                              $clog2(TAPS)-1:0] neg_count,
    output wire                                                                  neg_first,
    output wire                                                                  neg_last,
    output wire                                                                  coef_saturated
);

    localparam integer LANES = TAPS / `ALP_GROUPS;
    localparam integer TAIL_TAPS = TAPS - HEAD_TAPS;
    localparam integer CHUNK = TAIL_TAPS / CHUNKS;
    localparam integer ROW_W = USE_W + 1;
    localparam integer PART_W = ROW_W + $clog2(CHUNK);
    localparam integer HEAD_LANES = HEAD_TAPS / `ALP_GROUPS;
    localparam integer HEAD_FRAC_W = FRAC_W + HEAD_USE_W - USE_W;
    localparam integer HEAD_ROW_W = HEAD_USE_W + 1;
    localparam integer HEAD_PART_W = (HEAD_TAPS > 0) ? HEAD_ROW_W + $clog2(HEAD_TAPS) : 1;
    localparam integer COUNT_W = $clog2(TAPS);
    localparam integer COUNT_TREE_W = 1 + $clog2(TAPS - 1);

    // Line position of the symbol aligned with the error, lane 0 of groups 0 and 1
    localparam integer ALIGN_POS = 11;
    localparam integer POSITIONS = TAPS + ALIGN_POS - 1;

    wire [   TAPS*STATE_W-1:0] coef;
    wire [  LANES*STATE_W-1:0] read_data;
    wire [          LANES-1:0] lane_saturated;
    wire [      POSITIONS-1:0] sym_one;
    wire [      POSITIONS-1:0] sym_two;
    wire [      POSITIONS-1:0] sym_neg;
    wire [TAIL_TAPS*ROW_W-1:0] row_even;
    wire [TAIL_TAPS*ROW_W-1:0] row_odd;
    wire [    HEAD_PART_W-1:0] head_sum_even;
    wire [    HEAD_PART_W-1:0] head_sum_odd;
    wire [  CHUNKS*PART_W-1:0] chunk_even;
    wire [  CHUNKS*PART_W-1:0] chunk_odd;
    wire [           TAPS-2:0] neg_terms;
    wire [   COUNT_TREE_W-1:0] neg_sum;
    wire                       bank_write;

    reg  [  CHUNKS*PART_W-1:0] partial_even_reg;
    reg  [  CHUNKS*PART_W-1:0] partial_odd_reg;
    reg  [    HEAD_PART_W-1:0] head_even_reg;
    reg  [    HEAD_PART_W-1:0] head_odd_reg;
    reg  [        COUNT_W-1:0] neg_count_reg;
    reg                        neg_first_reg;
    reg                        neg_last_reg;

    genvar k;
    genvar l;
    genvar c;
    genvar b;

    // Decode line symbols; codes outside -2..+2 give a zero product
    generate
        for (k = 0; k < POSITIONS; k = k + 1) begin : g_decode
            wire [`ALP_SYM_W-1:0] sym;

            assign sym = line[k*`ALP_SYM_W+:`ALP_SYM_W];
            assign sym_one[k] = (sym == 3'b001) || (sym == 3'b111);
            assign sym_two[k] = (sym == 3'b010) || (sym == 3'b110);
            assign sym_neg[k] = (sym == 3'b111) || (sym == 3'b110);
        end
    endgenerate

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

    // Update lanes
    generate
        for (l = 0; l < LANES; l = l + 1) begin : g_lane
            localparam integer POS_LOW = 4 * l + ALIGN_POS;
            localparam integer POS_HIGH = POS_LOW + 2;
            localparam integer DITHER_POS = (7 * (LANE_BASE + l)) % LFSR_W;

            // Round head lanes further down by the factor of their coarser state LSB, with the
            // dither at the same weight as in the other lanes and zero below it
            localparam integer LANE_FRAC_W = (l < HEAD_LANES) ? HEAD_FRAC_W : FRAC_W;
            localparam integer DITHER_LOW = LANE_FRAC_W - FRAC_W;

            wire [LANE_FRAC_W-1:0] dither;

            // Take a window of the dither register, wrapping at its end
            for (b = 0; b < LANE_FRAC_W; b = b + 1) begin : g_dither
                if (b < DITHER_LOW) begin : g_zero
                    assign dither[b] = 1'b0;
                end else begin : g_window
                    assign dither[b] = lfsr[(DITHER_POS+b-DITHER_LOW)%LFSR_W];
                end
            end

            alp_canc_lane #(
                .STATE_W(STATE_W),
                .STEP_W (STEP_W),
                .FRAC_W (LANE_FRAC_W)
            ) u_lane (
                .clk         (clk),
                .grp_phase   (grp_phase),
                .coef_group  (coef[4*l*STATE_W+:4*STATE_W]),
                .sym_one     ({sym_one[POS_HIGH], sym_one[POS_LOW]}),
                .sym_two     ({sym_two[POS_HIGH], sym_two[POS_LOW]}),
                .sym_neg     ({sym_neg[POS_HIGH], sym_neg[POS_LOW]}),
                .step        (step),
                .dither      (dither),
                .hold        (bank_hold),
                .load_preload(preload),
                .load_clear  (clear),
                .pre_word    (pre_data[l*`ALP_COEF_W+:`ALP_COEF_W]),
                .read_value  (read_data[l*STATE_W+:STATE_W]),
                .write_value (write_data[l*STATE_W+:STATE_W]),
                .saturated   (lane_saturated[l])
            );
        end
    endgenerate

    assign coef_saturated = bank_write && (|lane_saturated);

    // Form product rows: tap k meets position k + 1 for the even output and k for the odd
    generate
        for (k = HEAD_TAPS; k < TAPS; k = k + 1) begin : g_row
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
            assign row_even[(k-HEAD_TAPS)*ROW_W+:ROW_W] = pick_even ^ {ROW_W{sym_neg[k+1]}};
            assign row_odd[(k-HEAD_TAPS)*ROW_W+:ROW_W] = pick_odd ^ {ROW_W{sym_neg[k]}};
        end
    endgenerate

    // Form and sum the wider rows of the head taps, which use more state bits at the same LSB
    generate
        if (HEAD_TAPS > 0) begin : g_head
            wire [HEAD_TAPS*HEAD_ROW_W-1:0] head_row_even;
            wire [HEAD_TAPS*HEAD_ROW_W-1:0] head_row_odd;

            for (k = 0; k < HEAD_TAPS; k = k + 1) begin : g_head_row
                wire [HEAD_USE_W-1:0] used;
                wire [HEAD_ROW_W-1:0] single;
                wire [HEAD_ROW_W-1:0] twice;
                wire [HEAD_ROW_W-1:0] pick_even;
                wire [HEAD_ROW_W-1:0] pick_odd;

                assign used = coef[k*STATE_W+STATE_W-HEAD_USE_W+:HEAD_USE_W];
                assign single = {used[HEAD_USE_W-1], used};
                assign twice = {used, 1'b0};
                assign pick_even = sym_one[k+1] ? single : sym_two[k+1] ? twice : {HEAD_ROW_W{1'b0}};
                assign pick_odd = sym_one[k] ? single : sym_two[k] ? twice : {HEAD_ROW_W{1'b0}};
                assign head_row_even[k*HEAD_ROW_W+:HEAD_ROW_W] = pick_even ^ {HEAD_ROW_W{sym_neg[k+1]}};
                assign head_row_odd[k*HEAD_ROW_W+:HEAD_ROW_W] = pick_odd ^ {HEAD_ROW_W{sym_neg[k]}};
            end

            alp_sum_tree #(
                .TERMS(HEAD_TAPS),
                .IN_W (HEAD_ROW_W),
                .OUT_W(HEAD_PART_W)
            ) u_head_even (
                .terms(head_row_even),
                .sum  (head_sum_even)
            );

            alp_sum_tree #(
                .TERMS(HEAD_TAPS),
                .IN_W (HEAD_ROW_W),
                .OUT_W(HEAD_PART_W)
            ) u_head_odd (
                .terms(head_row_odd),
                .sum  (head_sum_odd)
            );
        end else begin : g_no_head
            assign head_sum_even = 1'b0;
            assign head_sum_odd  = 1'b0;
        end
    endgenerate

    // Sum each chunk of rows
    generate
        for (c = 0; c < CHUNKS; c = c + 1) begin : g_chunk
            alp_sum_tree #(
                .TERMS(CHUNK),
                .IN_W (ROW_W),
                .OUT_W(PART_W)
            ) u_even (
                .terms(row_even[c*CHUNK*ROW_W+:CHUNK*ROW_W]),
                .sum  (chunk_even[c*PART_W+:PART_W])
            );

            alp_sum_tree #(
                .TERMS(CHUNK),
                .IN_W (ROW_W),
                .OUT_W(PART_W)
            ) u_odd (
                .terms(row_odd[c*CHUNK*ROW_W+:CHUNK*ROW_W]),
                .sum  (chunk_odd[c*PART_W+:PART_W])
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

    // Register the first pipeline stage
    always @(posedge clk) begin
        partial_even_reg <= chunk_even;
        partial_odd_reg <= chunk_odd;
        head_even_reg <= head_sum_even;
        head_odd_reg <= head_sum_odd;
        neg_count_reg <= neg_sum[COUNT_W-1:0];
        neg_first_reg <= sym_neg[0];
        neg_last_reg <= sym_neg[TAPS];
    end

    assign partial_even = partial_even_reg;
    assign partial_odd = partial_odd_reg;
    assign head_even = head_even_reg;
    assign head_odd = head_odd_reg;
    assign neg_count = neg_count_reg;
    assign neg_first = neg_first_reg;
    assign neg_last = neg_last_reg;

endmodule
