// NEXT cancellers of one pair

`include "alp_defines.vh"

module alp_next (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [3*`ALP_LINE_W-1:0] tx_lines,
    input  wire [2*`ALP_CERR_W-1:0] canc_err,
    input  wire [    `ALP_MU_W-1:0] mu,
    input  wire                     adapt,
    input  wire                     canc_off,
    input  wire [              2:0] clear,
    input  wire [ `ALP_GROUP_W-1:0] grp_phase,
    input  wire [              2:0] op_sel,
    input  wire                     op_snapshot,
    input  wire                     op_preload,
    input  wire [  `ALP_XFER_W-1:0] pre_data,
    output wire                     cap_valid,
    output wire [ `ALP_GROUP_W-1:0] cap_group,
    output wire [  `ALP_XFER_W-1:0] cap_data,
    output wire [2*`ALP_CANC_W-1:0] est,
    output wire                     sat_event
);

    localparam integer CANCELLERS = `ALP_NEXT_PER_PAIR;
    localparam integer TAPS = `ALP_NEXT_TAPS;
    localparam integer LANES = `ALP_NEXT_LANES;
    localparam integer USE_W = `ALP_NEXT_USE_W;

    // Keep the used bits and six bits below them, as the echo canceller does from tap 8 on
    localparam integer STATE_W = USE_W + `ALP_COEF_W - `ALP_EC_USE_W;
    localparam integer CHUNKS = 2;
    localparam integer STEP_W = `ALP_CERR_W + (1 << `ALP_MU_W) - 1;
    localparam integer FRAC_W = 10;
    localparam integer LFSR_W = 17;
    localparam integer PART_W = USE_W + 1 + $clog2(TAPS / CHUNKS);
    localparam integer HEAD_PART_W = 1;
    localparam integer PARTS = CANCELLERS * CHUNKS;
    localparam integer SUM_W = PART_W + $clog2(PARTS);
    localparam integer COUNT_W = $clog2(TAPS);
    localparam integer CORR_TERM_W = COUNT_W + 2;
    localparam integer CORR_W = CORR_TERM_W + $clog2(2 * CANCELLERS);
    localparam integer CAP_W = LANES * STATE_W;

    wire        [                  STEP_W-1:0] step;
    wire        [                  LFSR_W-1:0] lfsr;
    wire        [CANCELLERS*LANES*STATE_W-1:0] write_data;
    wire                                       bank_hold;
    wire        [            PARTS*PART_W-1:0] partial_even;
    wire        [            PARTS*PART_W-1:0] partial_odd;
    wire        [2*CANCELLERS*CORR_TERM_W-1:0] corr_terms_even;
    wire        [2*CANCELLERS*CORR_TERM_W-1:0] corr_terms_odd;
    wire        [              CANCELLERS-1:0] coef_saturated;
    wire        [                   SUM_W-1:0] sum_even;
    wire        [                   SUM_W-1:0] sum_odd;
    wire        [                  CORR_W-1:0] correction_even;
    wire        [                  CORR_W-1:0] correction_odd;
    wire signed [             `ALP_CANC_W-1:0] clamp_even;
    wire signed [             `ALP_CANC_W-1:0] clamp_odd;
    wire                                       over_even;
    wire                                       over_odd;
    wire        [                   CAP_W-1:0] cap_words;

    reg         [           2*`ALP_CANC_W-1:0] est_reg;
    reg                                        sat_reg;
    reg         [              CANCELLERS-1:0] cap_sel_reg;
    reg         [            `ALP_GROUP_W-1:0] cap_group_reg;

    genvar k;
    genvar l;

    assign bank_hold = canc_off || !rst_n;

    // Step scaling and dither, shared by the three cancellers
    alp_canc_step #(
        .STEP_W(STEP_W),
        .LFSR_W(LFSR_W)
    ) u_step (
        .clk     (clk),
        .rst_n   (rst_n),
        .canc_err(canc_err),
        .mu      (mu),
        .adapt   (adapt && !bank_hold),
        .slot_odd(grp_phase[0]),
        .step    (step),
        .lfsr    (lfsr)
    );

    // Cancellers over the other pairs' lines in ascending pair order
    generate
        for (k = 0; k < CANCELLERS; k = k + 1) begin : g_canc
            wire [    COUNT_W-1:0] neg_count;
            wire                   neg_first;
            wire                   neg_last;
            wire [HEAD_PART_W-1:0] unused_head_even;
            wire [HEAD_PART_W-1:0] unused_head_odd;

            alp_canc_core #(
                .TAPS     (TAPS),
                .USE_W    (USE_W),
                .STATE_W  (STATE_W),
                .CHUNKS   (CHUNKS),
                .LANE_BASE(k * LANES),
                .STEP_W   (STEP_W),
                .FRAC_W   (FRAC_W),
                .LFSR_W   (LFSR_W)
            ) u_core (
                .clk           (clk),
                .line          (tx_lines[k*`ALP_LINE_W+:`ALP_LINE_W]),
                .step          (step),
                .lfsr          (lfsr),
                .grp_phase     (grp_phase),
                .adapt         (adapt),
                .clear         (clear[k]),
                .preload       (op_sel[k] && op_preload),
                .bank_hold     (bank_hold),
                .pre_data      (pre_data[LANES*`ALP_COEF_W-1:0]),
                .write_data    (write_data[k*LANES*STATE_W+:LANES*STATE_W]),
                .partial_even  (partial_even[k*CHUNKS*PART_W+:CHUNKS*PART_W]),
                .partial_odd   (partial_odd[k*CHUNKS*PART_W+:CHUNKS*PART_W]),
                .head_even     (unused_head_even),
                .head_odd      (unused_head_odd),
                .neg_count     (neg_count),
                .neg_first     (neg_first),
                .neg_last      (neg_last),
                .coef_saturated(coef_saturated[k])
            );

            assign corr_terms_even[2*k*CORR_TERM_W+:2*CORR_TERM_W] = {
                {(CORR_TERM_W - 1) {1'b0}}, neg_last, 2'b00, neg_count
            };
            assign corr_terms_odd[2*k*CORR_TERM_W+:2*CORR_TERM_W] = {
                {(CORR_TERM_W - 1) {1'b0}}, neg_first, 2'b00, neg_count
            };
        end
    endgenerate

    // Add the chunks of all three cancellers
    alp_sum_tree #(
        .TERMS(PARTS),
        .IN_W (PART_W),
        .OUT_W(SUM_W)
    ) u_sum_even (
        .terms(partial_even),
        .sum  (sum_even)
    );

    alp_sum_tree #(
        .TERMS(PARTS),
        .IN_W (PART_W),
        .OUT_W(SUM_W)
    ) u_sum_odd (
        .terms(partial_odd),
        .sum  (sum_odd)
    );

    // Collect the +1 of every inverted row into one correction per output
    alp_sum_tree #(
        .TERMS(2 * CANCELLERS),
        .IN_W (CORR_TERM_W),
        .OUT_W(CORR_W)
    ) u_corr_even (
        .terms(corr_terms_even),
        .sum  (correction_even)
    );

    alp_sum_tree #(
        .TERMS(2 * CANCELLERS),
        .IN_W (CORR_TERM_W),
        .OUT_W(CORR_W)
    ) u_corr_odd (
        .terms(corr_terms_odd),
        .sum  (correction_odd)
    );

    // Add the correction and saturate once for the three cancellers
    alp_sat_add #(
        .A_W  (SUM_W),
        .B_W  (SUM_W),
        .OUT_W(`ALP_CANC_W)
    ) u_clamp_even (
        .a        ($signed(sum_even)),
        .b        ($signed({{(SUM_W - CORR_W) {1'b0}}, correction_even})),
        .sum      (clamp_even),
        .saturated(over_even)
    );

    alp_sat_add #(
        .A_W  (SUM_W),
        .B_W  (SUM_W),
        .OUT_W(`ALP_CANC_W)
    ) u_clamp_odd (
        .a        ($signed(sum_odd)),
        .b        ($signed({{(SUM_W - CORR_W) {1'b0}}, correction_odd})),
        .sum      (clamp_odd),
        .saturated(over_odd)
    );

    // Register the estimates; canc_off forces zero
    always @(posedge clk) begin
        if (canc_off) begin
            est_reg <= {(2 * `ALP_CANC_W) {1'b0}};
        end else begin
            est_reg <= {clamp_odd, clamp_even};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sat_reg <= 1'b0;
        end else begin
            sat_reg <= (|coef_saturated) || (!canc_off && (over_even || over_odd));
        end
    end

    // Remember the canceller selected in a snapshot clock
    always @(posedge clk) begin
        if (!rst_n) begin
            cap_sel_reg <= {CANCELLERS{1'b0}};
        end else begin
            cap_sel_reg <= op_sel & {CANCELLERS{op_snapshot}};
        end
    end

    always @(posedge clk) begin
        cap_group_reg <= grp_phase;
    end

    // Present its write registers in the next clock
    assign cap_words = ({CAP_W{cap_sel_reg[0]}} & write_data[0*CAP_W+:CAP_W]) |
                       ({CAP_W{cap_sel_reg[1]}} & write_data[1*CAP_W+:CAP_W]) |
                       ({CAP_W{cap_sel_reg[2]}} & write_data[2*CAP_W+:CAP_W]);

    assign est = est_reg;
    assign sat_event = sat_reg;
    assign cap_valid = |cap_sel_reg;
    assign cap_group = cap_group_reg & {`ALP_GROUP_W{cap_valid}};
    // Sign-extend each word to the transfer width
    generate
        for (l = 0; l < `ALP_XFER_LANES; l = l + 1) begin : g_cap
            if (l < LANES) begin : g_used
                wire [STATE_W-1:0] word;

                assign word = cap_words[l*STATE_W+:STATE_W];
                assign cap_data[l*`ALP_COEF_W+:`ALP_COEF_W] = {{(`ALP_COEF_W - STATE_W) {word[STATE_W-1]}}, word};
            end else begin : g_unused
                assign cap_data[l*`ALP_COEF_W+:`ALP_COEF_W] = {`ALP_COEF_W{1'b0}};
            end
        end
    endgenerate

endmodule
