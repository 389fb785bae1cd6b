// Echo canceller

`include "alp_defines.vh"

module alp_ec (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `ALP_LINE_W-1:0] tx_line,
    input  wire [2*`ALP_CERR_W-1:0] canc_err,
    input  wire [    `ALP_MU_W-1:0] mu,
    input  wire                     adapt,
    input  wire                     canc_off,
    input  wire                     clear,
    input  wire [ `ALP_GROUP_W-1:0] grp_phase,
    input  wire                     op_sel,
    input  wire                     op_snapshot,
    input  wire                     op_preload,
    input  wire [  `ALP_XFER_W-1:0] pre_data,
    output wire                     cap_valid,
    output wire [ `ALP_GROUP_W-1:0] cap_group,
    output wire [  `ALP_XFER_W-1:0] cap_data,
    output wire [2*`ALP_CANC_W-1:0] est,
    output wire                     sat_event
);

    localparam integer TAPS = `ALP_EC_TAPS;
    localparam integer LANES = `ALP_EC_LANES;
    localparam integer USE_W = `ALP_EC_USE_W;
    localparam integer HEAD_TAPS = `ALP_EC_HEAD_TAPS;
    localparam integer HEAD_USE_W = `ALP_EC_HEAD_USE_W;
    localparam integer STATE_W = `ALP_COEF_W;
    localparam integer CHUNKS = 4;
    localparam integer STEP_W = `ALP_CERR_W + (1 << `ALP_MU_W) - 1;
    localparam integer FRAC_W = 10;
    localparam integer LFSR_W = 17;
    localparam integer PART_W = USE_W + 1 + $clog2((TAPS - HEAD_TAPS) / CHUNKS);
    localparam integer HEAD_PART_W = HEAD_USE_W + 1 + $clog2(HEAD_TAPS);
    localparam integer COUNT_W = $clog2(TAPS);
    localparam integer SUM_W = PART_W + $clog2(CHUNKS);
    localparam integer CORR_W = COUNT_W + 2;
    localparam integer ADD_W = ((HEAD_PART_W > CORR_W) ? HEAD_PART_W : CORR_W) + 1;

    wire        [       STEP_W-1:0] step;
    wire        [       LFSR_W-1:0] lfsr;
    wire        [LANES*STATE_W-1:0] write_data;
    wire                            bank_hold;
    wire        [CHUNKS*PART_W-1:0] partial_even;
    wire        [CHUNKS*PART_W-1:0] partial_odd;
    wire        [  HEAD_PART_W-1:0] head_even;
    wire        [  HEAD_PART_W-1:0] head_odd;
    wire        [        ADD_W-1:0] addend_even;
    wire        [        ADD_W-1:0] addend_odd;
    wire        [      COUNT_W-1:0] neg_count;
    wire                            neg_first;
    wire                            neg_last;
    wire                            coef_saturated;
    wire        [        SUM_W-1:0] sum_even;
    wire        [        SUM_W-1:0] sum_odd;
    wire        [       CORR_W-1:0] correction_even;
    wire        [       CORR_W-1:0] correction_odd;
    wire signed [  `ALP_CANC_W-1:0] clamp_even;
    wire signed [  `ALP_CANC_W-1:0] clamp_odd;
    wire                            over_even;
    wire                            over_odd;
    wire                            capture;

    reg         [2*`ALP_CANC_W-1:0] est_reg;
    reg                             sat_reg;
    reg                             cap_valid_reg;
    reg         [ `ALP_GROUP_W-1:0] cap_group_reg;

    assign bank_hold = canc_off || !rst_n;

    // Step scaling and dither, shared by all lanes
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

    // Bank, lanes and first adder stage
    alp_canc_core #(
        .TAPS      (TAPS),
        .USE_W     (USE_W),
        .HEAD_TAPS (HEAD_TAPS),
        .HEAD_USE_W(HEAD_USE_W),
        .STATE_W   (STATE_W),
        .CHUNKS    (CHUNKS),
        .LANE_BASE (0),
        .STEP_W    (STEP_W),
        .FRAC_W    (FRAC_W),
        .LFSR_W    (LFSR_W)
    ) u_core (
        .clk           (clk),
        .line          (tx_line),
        .step          (step),
        .lfsr          (lfsr),
        .grp_phase     (grp_phase),
        .adapt         (adapt),
        .clear         (clear),
        .preload       (op_sel && op_preload),
        .bank_hold     (bank_hold),
        .pre_data      (pre_data[LANES*`ALP_COEF_W-1:0]),
        .write_data    (write_data),
        .partial_even  (partial_even),
        .partial_odd   (partial_odd),
        .head_even     (head_even),
        .head_odd      (head_odd),
        .neg_count     (neg_count),
        .neg_first     (neg_first),
        .neg_last      (neg_last),
        .coef_saturated(coef_saturated)
    );

    // Add the chunks
    alp_sum_tree #(
        .TERMS(CHUNKS),
        .IN_W (PART_W),
        .OUT_W(SUM_W)
    ) u_sum_even (
        .terms(partial_even),
        .sum  (sum_even)
    );

    alp_sum_tree #(
        .TERMS(CHUNKS),
        .IN_W (PART_W),
        .OUT_W(SUM_W)
    ) u_sum_odd (
        .terms(partial_odd),
        .sum  (sum_odd)
    );

    // Collect the +1 of every inverted row into one correction per output
    assign correction_even = {2'b00, neg_count} + {{(COUNT_W + 1) {1'b0}}, neg_last};
    assign correction_odd = {2'b00, neg_count} + {{(COUNT_W + 1) {1'b0}}, neg_first};

    // Add the head taps to the correction
    assign addend_even = {{(ADD_W - HEAD_PART_W) {head_even[HEAD_PART_W-1]}}, head_even} +
                         {{(ADD_W - CORR_W) {1'b0}}, correction_even};
    assign addend_odd  = {{(ADD_W - HEAD_PART_W) {head_odd[HEAD_PART_W-1]}}, head_odd} +
                         {{(ADD_W - CORR_W) {1'b0}}, correction_odd};

    // Add the correction and saturate
    alp_sat_add #(
        .A_W  (SUM_W),
        .B_W  (ADD_W),
        .OUT_W(`ALP_CANC_W)
    ) u_clamp_even (
        .a        ($signed(sum_even)),
        .b        ($signed(addend_even)),
        .sum      (clamp_even),
        .saturated(over_even)
    );

    alp_sat_add #(
        .A_W  (SUM_W),
        .B_W  (ADD_W),
        .OUT_W(`ALP_CANC_W)
    ) u_clamp_odd (
        .a        ($signed(sum_odd)),
        .b        ($signed(addend_odd)),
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
            sat_reg <= coef_saturated || (!canc_off && (over_even || over_odd));
        end
    end

    // Present the write registers in the clock after a snapshot clock
    assign capture = op_sel && op_snapshot;

    always @(posedge clk) begin
        if (!rst_n) begin
            cap_valid_reg <= 1'b0;
        end else begin
            cap_valid_reg <= capture;
        end
    end

    always @(posedge clk) begin
        cap_group_reg <= grp_phase;
    end

    assign est = est_reg;
    assign sat_event = sat_reg;
    assign cap_valid = cap_valid_reg;
    assign cap_group = cap_group_reg & {`ALP_GROUP_W{cap_valid_reg}};
    assign cap_data = write_data & {(LANES * STATE_W) {cap_valid_reg}};

endmodule
