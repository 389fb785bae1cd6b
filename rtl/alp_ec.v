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
    localparam integer STATE_W = `ALP_COEF_W;
    localparam integer CHUNKS = 4;
    localparam integer STEP_W = `ALP_CERR_W + (1 << `ALP_MU_W) - 1;
    localparam integer FRAC_W = 10;
    localparam integer LFSR_W = 17;
    localparam integer PART_W = USE_W + 1 + $clog2(TAPS / CHUNKS);
    localparam integer COUNT_W = $clog2(TAPS);
    localparam integer SUM_W = PART_W + $clog2(CHUNKS);
    localparam integer CORR_W = COUNT_W + 2;

    wire        [       STEP_W-1:0] step;
    wire        [       LFSR_W-1:0] lfsr;
    wire        [LANES*STATE_W-1:0] read_data;
    wire        [CHUNKS*PART_W-1:0] partial_even;
    wire        [CHUNKS*PART_W-1:0] partial_odd;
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
    reg         [LANES*STATE_W-1:0] cap_data_reg;

    // Step scaling and dither, shared by all lanes
    alp_canc_step #(
        .STEP_W(STEP_W),
        .LFSR_W(LFSR_W)
    ) u_step (
        .clk     (clk),
        .rst_n   (rst_n),
        .canc_err(canc_err),
        .mu      (mu),
        .slot_odd(grp_phase[0]),
        .step    (step),
        .lfsr    (lfsr)
    );

    // Bank, lanes and first adder stage
    alp_canc_core #(
        .TAPS     (TAPS),
        .USE_W    (USE_W),
        .STATE_W  (STATE_W),
        .CHUNKS   (CHUNKS),
        .LANE_BASE(0),
        .STEP_W   (STEP_W),
        .FRAC_W   (FRAC_W),
        .LFSR_W   (LFSR_W)
    ) u_core (
        .clk           (clk),
        .line          (tx_line),
        .step          (step),
        .lfsr          (lfsr),
        .grp_phase     (grp_phase),
        .adapt         (adapt),
        .clear         (clear),
        .preload       (op_sel && op_preload),
        .bank_hold     (canc_off || !rst_n),
        .pre_data      (pre_data[LANES*`ALP_COEF_W-1:0]),
        .read_data     (read_data),
        .partial_even  (partial_even),
        .partial_odd   (partial_odd),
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
    assign correction_odd  = {2'b00, neg_count} + {{(COUNT_W + 1) {1'b0}}, neg_first};

    // Add the correction and saturate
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
            sat_reg <= coef_saturated || (!canc_off && (over_even || over_odd));
        end
    end

    // Capture the group read in a snapshot clock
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
        cap_data_reg  <= read_data;
    end

    assign est = est_reg;
    assign sat_event = sat_reg;
    assign cap_valid = cap_valid_reg;
    assign cap_group = cap_group_reg & {`ALP_GROUP_W{cap_valid_reg}};
    assign cap_data = cap_data_reg & {(LANES * STATE_W) {cap_valid_reg}};

endmodule
