// NEXT cancellers of one pair

`include "alp_defines.vh"
`include "alp_canc_taper.vh"

module alp_next (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [3*`ALP_LINE_W-1:0] tx_lines,
    input  wire [2*`ALP_CERR_W-1:0] canc_err,
    input  wire [    `ALP_MU_W-1:0] mu,
    input  wire                     adapt,
    input  wire                     canc_off,
    input  wire [              2:0] clear,
    input  wire [ `ALP_GROUP_W-1:0] grp_next,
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
    localparam integer STATE_W = `ALP_COEF_W;
    localparam integer SEG_TAPS = `ALP_CANC_SEG_TAPS;
    localparam [8*(TAPS/SEG_TAPS)-1:0] SEG_WIDTHS = `ALP_NEXT_SEG_WIDTHS;
    localparam integer CHUNK_SEGS = TAPS / SEG_TAPS;
    localparam integer STEP_W = `ALP_CERR_W + (1 << `ALP_MU_W) - 1;
    localparam integer LFSR_W = 17;
    localparam integer HIGH_BITS = high_bits(TAPS / SEG_TAPS);
    localparam integer CORE_W = widest(TAPS / SEG_TAPS) + 2 + $clog2(TAPS);
    localparam integer SUM_W = CORE_W + $clog2(CANCELLERS);
    localparam integer CAP_W = LANES * STATE_W;

    // Bits of the whole parts of the step over all segments, each at most twice the state range
    function integer high_bits;
        input integer segments;
        integer s;
        integer width;
        begin
            high_bits = 0;
            for (s = 0; s < segments; s = s + 1) begin
                width = STEP_W + 1 + STATE_W - `ALP_CANC_STEP_SHIFT - $signed({24'd0, SEG_WIDTHS[8*s+:8]});
                high_bits = high_bits + ((width > STATE_W + 1) ? STATE_W + 1 : width);
            end
        end
    endfunction

    // Widest used value of the taper
    function integer widest;
        input integer segments;
        integer s;
        begin
            widest = 0;
            for (s = 0; s < segments; s = s + 1) begin
                if ($signed({24'd0, SEG_WIDTHS[8*s+:8]}) > widest) begin
                    widest = $signed({24'd0, SEG_WIDTHS[8*s+:8]});
                end
            end
        end
    endfunction

    wire [               HIGH_BITS-1:0] high_one;
    wire [               HIGH_BITS-1:0] high_two;
    wire [           TAPS/SEG_TAPS-1:0] round_one;
    wire [           TAPS/SEG_TAPS-1:0] round_two;
    wire [CANCELLERS*LANES*STATE_W-1:0] write_data;
    wire                                bank_hold;
    wire                                adapt_on;
    wire [       CANCELLERS*CORE_W-1:0] core_even;
    wire [       CANCELLERS*CORE_W-1:0] core_odd;
    wire [              CANCELLERS-1:0] coef_saturated;
    wire [                   SUM_W-1:0] sum_even;
    wire [                   SUM_W-1:0] sum_odd;
    wire [             `ALP_CANC_W-1:0] clamp_even;
    wire [             `ALP_CANC_W-1:0] clamp_odd;
    wire                                over_even;
    wire                                over_odd;
    wire [                   CAP_W-1:0] cap_words;
    wire [            `ALP_GROUP_W-1:0] grp_phase;

    reg  [       CANCELLERS*CORE_W-1:0] core_even_reg;
    reg  [       CANCELLERS*CORE_W-1:0] core_odd_reg;
    reg  [           2*`ALP_CANC_W-1:0] est_reg;
    reg                                 sat_reg;
    wire [3*`ALP_GROUPS-1:0]             loaded;
    wire [  `ALP_GROUPS-1:0]             slot_group;
    reg  [                 2:0]             settled_reg;
    reg  [              CANCELLERS-1:0] cap_sel_reg;
    reg  [            `ALP_GROUP_W-1:0] cap_group_reg;
    reg  [            `ALP_GROUP_W-1:0] grp_phase_reg;

    genvar k;

    // Keep a copy of the update slot for the step and capture logic
    always @(posedge clk) begin
        grp_phase_reg <= grp_next;
    end

    assign grp_phase = grp_phase_reg;

    assign bank_hold = canc_off || !rst_n;

    // Adapt only in slots without a preload or clear. In alp_next a preload or clear of one
    // canceller also holds the other two, so that the lanes need no gate of their own.
    // The step and the lane select leave out the reset to keep the reset port off the update
    // adders. In reset bank_hold blocks the bank write and the write registers are not captured.
    assign adapt_on  = adapt && !canc_off && !((|op_sel) && op_preload) && !(|clear);

    // Step scaling and dither, shared by the three cancellers
    alp_canc_step #(
        .STEP_W    (STEP_W),
        .LFSR_W    (LFSR_W),
        .SEGS      (TAPS / SEG_TAPS),
        .SEG_WIDTHS(SEG_WIDTHS),
        .STATE_W   (STATE_W),
        .STEP_SHIFT(`ALP_CANC_STEP_SHIFT)
    ) u_step (
        .clk      (clk),
        .rst_n    (rst_n),
        .canc_err (canc_err),
        .mu       (mu),
        .adapt    (adapt_on),
        .slot_odd (grp_phase[0]),
        .high_one (high_one),
        .high_two (high_two),
        .round_one(round_one),
        .round_two(round_two)
    );

    // Cancellers over the other pairs' lines in ascending pair order
    generate
        for (k = 0; k < CANCELLERS; k = k + 1) begin : g_canc
            alp_canc_core #(
                .TAPS      (TAPS),
                .SEG_TAPS  (SEG_TAPS),
                .SEG_WIDTHS(SEG_WIDTHS),
                .CHUNK_SEGS(CHUNK_SEGS),
                .STATE_W   (STATE_W),
                .STEP_W    (STEP_W),
                .STEP_SHIFT(`ALP_CANC_STEP_SHIFT),
                .SUM_W     (CORE_W)
            ) u_core (
                .clk           (clk),
                .line          (tx_lines[k*`ALP_LINE_W+:`ALP_LINE_W]),
                .high_one      (high_one),
                .high_two      (high_two),
                .round_one     (round_one),
                .round_two     (round_two),
                .grp_next      (grp_next),
                .adapt         (adapt),
                .clear         (clear[k]),
                .preload       (op_sel[k] && op_preload),
                .bank_hold     (bank_hold),
                .lane_hold     (canc_off),
                .pre_data      (pre_data[LANES*`ALP_COEF_W-1:0]),
                .write_data    (write_data[k*LANES*STATE_W+:LANES*STATE_W]),
                .sum_even      (core_even[k*CORE_W+:CORE_W]),
                .sum_odd       (core_odd[k*CORE_W+:CORE_W]),
                .coef_saturated(coef_saturated[k])
            );
        end
    endgenerate

    // Register each canceller's exact sums. The three are added in the next clock, because the
    // product rows and trees from the line inputs fill the first clock of a laid-out unit.
    always @(posedge clk) begin
        core_even_reg <= core_even;
        core_odd_reg  <= core_odd;
    end

    // Add the three cancellers
    alp_sum_tree #(
        .TERMS(CANCELLERS),
        .IN_W (CORE_W),
        .OUT_W(SUM_W)
    ) u_sum_even (
        .terms(core_even_reg),
        .sum  (sum_even)
    );

    alp_sum_tree #(
        .TERMS(CANCELLERS),
        .IN_W (CORE_W),
        .OUT_W(SUM_W)
    ) u_sum_odd (
        .terms(core_odd_reg),
        .sum  (sum_odd)
    );

    // Saturate once for the three cancellers
    assign over_even = (sum_even[SUM_W-1:`ALP_CANC_W-1] != {(SUM_W - `ALP_CANC_W + 1) {sum_even[SUM_W-1]}});
    assign over_odd = (sum_odd[SUM_W-1:`ALP_CANC_W-1] != {(SUM_W - `ALP_CANC_W + 1) {sum_odd[SUM_W-1]}});
    assign clamp_even = over_even ? {sum_even[SUM_W-1], {(`ALP_CANC_W - 1) {!sum_even[SUM_W-1]}}} :
                                    sum_even[`ALP_CANC_W-1:0];
    assign clamp_odd = over_odd ? {sum_odd[SUM_W-1], {(`ALP_CANC_W - 1) {!sum_odd[SUM_W-1]}}} :
                                  sum_odd[`ALP_CANC_W-1:0];

    // Register the estimates; canc_off forces zero
    always @(posedge clk) begin
        if (canc_off) begin
            est_reg <= {(2 * `ALP_CANC_W) {1'b0}};
        end else begin
            est_reg <= {clamp_odd, clamp_even};
        end
    end

    // Count estimate saturation only once every bank group of all three cancellers has been cleared or
    // preloaded since reset and the estimate pipeline has refilled, so uninitialized latches never raise the
    // status after power-up.
    assign slot_group = {{(`ALP_GROUPS - 1) {1'b0}}, 1'b1} << grp_phase;

    genvar loaded_index;
    generate
        for (loaded_index = 0; loaded_index < 3; loaded_index = loaded_index + 1) begin : g_loaded
            reg [`ALP_GROUPS-1:0] loaded_reg;

            always @(posedge clk) begin
                if (!rst_n) begin
                    loaded_reg <= {`ALP_GROUPS{1'b0}};
                end else if (clear[loaded_index] || (op_sel[loaded_index] && op_preload)) begin
                    loaded_reg <= loaded_reg | slot_group;
                end
            end

            assign loaded[loaded_index*`ALP_GROUPS+:`ALP_GROUPS] = loaded_reg;
        end
    endgenerate

    always @(posedge clk) begin
        if (!rst_n) begin
            settled_reg <= 3'b000;
        end else begin
            settled_reg <= {settled_reg[1:0], &loaded};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sat_reg <= 1'b0;
        end else begin
            sat_reg <= (|coef_saturated) || (settled_reg[2] && !canc_off && (over_even || over_odd));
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
    assign cap_data = {{(`ALP_XFER_W - CAP_W) {1'b0}}, cap_words};

endmodule
