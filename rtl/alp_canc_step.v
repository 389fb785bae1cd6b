// Canceller step and rounding

`include "alp_defines.vh"

module alp_canc_step #(
    parameter integer STEP_W     = 21,
    parameter integer LFSR_W     = 17,
    parameter integer SEGS       = 12,
    // Used bits per taper segment, 8 bits per segment with segment 0 lowest
    parameter         SEG_WIDTHS = {12{8'd10}},
    parameter integer STATE_W    = 16,
    parameter integer STEP_SHIFT = 14
) (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire [    2*`ALP_CERR_W-1:0] canc_err,
    input  wire [        `ALP_MU_W-1:0] mu,
    input  wire                         adapt,
    input  wire                         slot_odd,
    output wire [high_offset(SEGS)-1:0] high_one,
    output wire [high_offset(SEGS)-1:0] high_two,
    output wire [             SEGS-1:0] round_one,
    output wire [             SEGS-1:0] round_two
);

    // Fraction bits of the updates of segment s, below its state LSB
    function integer frac_w;
        input integer segment;
        begin
            frac_w = STEP_SHIFT + $signed({24'd0, SEG_WIDTHS[8*segment+:8]}) - STATE_W;
        end
    endfunction

    // Whole-LSB bits of twice the step in segment s, at most twice the state range
    function integer high_w;
        input integer segment;
        begin
            high_w = STEP_W + 1 - frac_w(segment);
            if (high_w > STATE_W + 1) begin
                high_w = STATE_W + 1;
            end
        end
    endfunction

    // Bits of the whole parts of the segments below s
    function integer high_offset;
        input integer segment;
        integer j;
        begin
            high_offset = 0;
            for (j = 0; j < segment; j = j + 1) begin
                high_offset = high_offset + high_w(j);
            end
        end
    endfunction

    localparam integer LFSR_STEPS = 4;
    localparam [LFSR_W-1:0] LFSR_SEED = {{(LFSR_W - 1) {1'b0}}, 1'b1};

    reg     [2*`ALP_CERR_W-1:0] err_reg;
    reg     [       LFSR_W-1:0] lfsr_reg;
    reg     [       LFSR_W-1:0] lfsr_next;

    wire    [  `ALP_CERR_W-1:0] slot_err;
    wire    [  `ALP_CERR_W-1:0] slot_term;
    wire    [       STEP_W-1:0] step;

    integer                     i;
    genvar s;

    // Retime the error; lanes use it one clock after it arrives
    always @(posedge clk) begin
        err_reg <= canc_err;
    end

    // Take the even slot for even groups, the odd slot for odd groups
    assign slot_err = slot_odd ? err_reg[`ALP_CERR_W+:`ALP_CERR_W] : err_reg[0+:`ALP_CERR_W];

    // Zero the step outside adaptation, so that every lane writes back the value it read
    assign slot_term = slot_err & {`ALP_CERR_W{adapt}};

    // Scale by the step exponent
    assign step = {{(STEP_W - `ALP_CERR_W) {slot_term[`ALP_CERR_W-1]}}, slot_term} << mu;

    // Advance the dither register x^17 + x^14 + 1 by four steps per clock
    always @(*) begin
        lfsr_next = lfsr_reg;
        for (i = 0; i < LFSR_STEPS; i = i + 1) begin
            lfsr_next = {lfsr_next[LFSR_W-2:0], lfsr_next[16] ^ lfsr_next[13]};
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            lfsr_reg <= LFSR_SEED;
        end else begin
            lfsr_reg <= lfsr_next;
        end
    end

    // Split the step and twice the step at the state LSB of each segment, once for all lanes
    generate
        for (s = 0; s < SEGS; s = s + 1) begin : g_segment
            localparam integer FRAC_W = frac_w(s);
            localparam integer HIGH_W = high_w(s);
            localparam integer ONE_W = STEP_W - FRAC_W;
            localparam integer HIGH_AT = high_offset(s);

            wire [STEP_W:0] twice;

            assign twice = {step, 1'b0};

            // Clamp a whole part past twice the state range, which saturates every state alike
            if (ONE_W + 1 > HIGH_W) begin : g_limit
                wire one_over;
                wire two_over;

                assign one_over = (step[STEP_W-1:HIGH_W-1+FRAC_W] != {(ONE_W - HIGH_W + 1) {step[STEP_W-1]}});
                assign two_over = (twice[STEP_W:HIGH_W-1+FRAC_W] != {(ONE_W - HIGH_W + 2) {step[STEP_W-1]}});
                assign high_one[HIGH_AT+:HIGH_W] = one_over ? {step[STEP_W-1], {(HIGH_W - 1) {!step[STEP_W-1]}}} :
                                                                     step[FRAC_W+:HIGH_W];
                assign high_two[HIGH_AT+:HIGH_W] = two_over ? {step[STEP_W-1], {(HIGH_W - 1) {!step[STEP_W-1]}}} :
                                                                     twice[FRAC_W+:HIGH_W];

                // Round a clamped part away from zero, so that its move reaches twice the state
                // range and every state overflows and flags its saturation
                assign round_one[s] = one_over ? !step[STEP_W-1] : (step[FRAC_W-1:0] > lfsr_reg[FRAC_W-1:0]);
                assign round_two[s] = two_over ? !step[STEP_W-1] : (twice[FRAC_W-1:0] > lfsr_reg[FRAC_W-1:0]);
            end else begin : g_fit
                assign high_one[HIGH_AT+:HIGH_W] = {step[STEP_W-1], step[STEP_W-1:FRAC_W]};
                assign high_two[HIGH_AT+:HIGH_W] = twice[STEP_W:FRAC_W];

                // Round up when the fraction exceeds the dither. Lanes of one clock share the
                // dither, which keeps each of them unbiased.
                assign round_one[s] = (step[FRAC_W-1:0] > lfsr_reg[FRAC_W-1:0]);
                assign round_two[s] = (twice[FRAC_W-1:0] > lfsr_reg[FRAC_W-1:0]);
            end
        end
    endgenerate

endmodule
