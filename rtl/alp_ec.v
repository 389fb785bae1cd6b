// Echo canceller

`include "alp_defines.vh"
`include "alp_canc_taper.vh"

module alp_ec (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [  `ALP_LINE_W-1:0] tx_line,
    input  wire [2*`ALP_CERR_W-1:0] canc_err,
    input  wire [    `ALP_MU_W-1:0] mu,
    input  wire                     adapt,
    input  wire                     canc_off,
    input  wire                     clear,
    input  wire [ `ALP_GROUP_W-1:0] grp_next,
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
    localparam integer STATE_W = `ALP_COEF_W;
    localparam integer SEG_TAPS = `ALP_CANC_SEG_TAPS;
    localparam [8*(TAPS/SEG_TAPS)-1:0] SEG_WIDTHS = `ALP_EC_SEG_WIDTHS;
    localparam integer CHUNK_SEGS = 4;
    localparam integer STEP_W = `ALP_CERR_W + (1 << `ALP_MU_W) - 1;
    localparam integer LFSR_W = 17;
    localparam integer HIGH_BITS = high_bits(TAPS / SEG_TAPS);
    localparam integer SUM_W = widest(TAPS / SEG_TAPS) + 2 + $clog2(TAPS);
    localparam integer FINE = `ALP_EC_FINE;
    localparam integer CORE_W = SUM_W + FINE;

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

    wire [    HIGH_BITS-1:0] high_one;
    wire [    HIGH_BITS-1:0] high_two;
    wire [TAPS/SEG_TAPS-1:0] round_one;
    wire [TAPS/SEG_TAPS-1:0] round_two;
    wire [LANES*STATE_W-1:0] write_data;
    wire                     bank_hold;
    wire                     adapt_on;
    wire [       CORE_W-1:0] total_even;
    wire [       CORE_W-1:0] total_odd;
    wire [        SUM_W-1:0] sum_even;
    wire [        SUM_W-1:0] sum_odd;
    wire                     coef_saturated;
    wire [  `ALP_CANC_W-1:0] clamp_even;
    wire [  `ALP_CANC_W-1:0] clamp_odd;
    wire                     over_even;
    wire                     over_odd;
    wire                     capture;
    wire [ `ALP_GROUP_W-1:0] grp_phase;

    reg  [        SUM_W-1:0] sum_even_reg;
    reg  [        SUM_W-1:0] sum_odd_reg;
    reg  [2*`ALP_CANC_W-1:0] est_reg;
    reg                      sat_reg;
    reg  [  `ALP_GROUPS-1:0] loaded_reg;
    reg  [              2:0] settled_reg;
    reg                      cap_valid_reg;
    reg  [ `ALP_GROUP_W-1:0] cap_group_reg;
    reg  [ `ALP_GROUP_W-1:0] grp_phase_reg;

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
    assign adapt_on  = adapt && !canc_off && !(op_sel && op_preload) && !clear;

    // Step scaling and dither, shared by all lanes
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

    // Bank, lanes and the tapered filter
    alp_canc_core #(
        .TAPS      (TAPS),
        .SEG_TAPS  (SEG_TAPS),
        .SEG_WIDTHS(SEG_WIDTHS),
        .CHUNK_SEGS(CHUNK_SEGS),
        .FINE      (FINE),
        .STATE_W   (STATE_W),
        .STEP_W    (STEP_W),
        .STEP_SHIFT(`ALP_CANC_STEP_SHIFT),
        .SUM_W     (CORE_W)
    ) u_core (
        .clk           (clk),
        .line          (tx_line),
        .high_one      (high_one),
        .high_two      (high_two),
        .round_one     (round_one),
        .round_two     (round_two),
        .grp_next      (grp_next),
        .adapt         (adapt),
        .clear         (clear),
        .preload       (op_sel && op_preload),
        .bank_hold     (bank_hold),
        .lane_hold     (canc_off),
        .pre_data      (pre_data[LANES*`ALP_COEF_W-1:0]),
        .write_data    (write_data),
        .sum_even      (total_even),
        .sum_odd       (total_odd),
        .coef_saturated(coef_saturated)
    );

    // Register the sums, rounded to the estimate LSB
    always @(posedge clk) begin
        sum_even_reg <= total_even[CORE_W-1:FINE];
        sum_odd_reg  <= total_odd[CORE_W-1:FINE];
    end

    generate
        if (FINE > 0) begin : g_round
            wire [2*FINE-1:0] unused_round;

            assign unused_round = {total_odd[FINE-1:0], total_even[FINE-1:0]};
        end
    endgenerate

    assign sum_even = sum_even_reg;
    assign sum_odd = sum_odd_reg;

    // Saturate once to the estimate width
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

    // Count estimate saturation only once every bank group has been cleared or preloaded since reset and
    // the estimate pipeline has refilled, so uninitialized latches never raise the status after power-up.
    always @(posedge clk) begin
        if (!rst_n) begin
            loaded_reg  <= {`ALP_GROUPS{1'b0}};
            settled_reg <= 3'b000;
        end else begin
            if (clear || (op_sel && op_preload)) begin
                loaded_reg[grp_phase] <= 1'b1;
            end
            settled_reg <= {settled_reg[1:0], &loaded_reg};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            sat_reg <= 1'b0;
        end else begin
            sat_reg <= coef_saturated || (settled_reg[2] && !canc_off && (over_even || over_odd));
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
