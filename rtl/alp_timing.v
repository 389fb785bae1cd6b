// Timing recovery

`include "alp_defines.vh"

module alp_timing (
    input  wire                                clk,
    input  wire                                rst_n,
    input  wire                                full_rst_n,
    input  wire                                cfg_role_master,
    input  wire                                cfg_mode_100tx,
    input  wire [                         1:0] cfg_rx_pair,
    input  wire [ `ALP_PAIRS*2*`ALP_SYM_W-1:0] dec_sym,
    input  wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0] eq_err,
    input  wire [  `ALP_PAIRS*`ALP_TILT_W-1:0] ffe_tilt,
    input  wire [               `ALP_MU_W-1:0] kp,
    input  wire [               `ALP_MU_W-1:0] ki,
    input  wire [               `ALP_MU_W-1:0] ko,
    input  wire [               `ALP_MU_W-1:0] ka,
    input  wire                                loop_run,
    input  wire                                loop_hold,
    input  wire [              `ALP_PAIRS-1:0] common_mask,
    input  wire [              `ALP_PAIRS-1:0] offset_run,
    input  wire [              `ALP_PAIRS-1:0] pair_start,
    input  wire [              `ALP_PAIRS-1:0] pair_retry,
    input  wire [              `ALP_PAIRS-1:0] cursor_hold,
    input  wire [              `ALP_PAIRS-1:0] energy_det,
    input  wire                                loop_clear,
    input  wire                                held_load,
    input  wire [ `ALP_PAIRS*`ALP_PHASE_W-1:0] held_phase,
    input  wire [             `ALP_FREQ_W-1:0] held_freq,
    output wire [ `ALP_PAIRS*`ALP_PHASE_W-1:0] phase_code,
    output wire [              `ALP_PAIRS-1:0] code_walking,
    output wire [             `ALP_FREQ_W-1:0] loop_freq,
    output wire                                sat_event
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer PHASE_W = `ALP_PHASE_W;
    localparam integer SYM_W = `ALP_SYM_W;
    localparam integer EQERR_W = `ALP_EQERR_W;
    localparam integer TILT_W = `ALP_TILT_W;
    localparam integer FREQ_W = `ALP_FREQ_W;
    localparam integer MU_W = `ALP_MU_W;
    localparam integer ERR_DROP = 4;
    localparam integer ERR_W = EQERR_W - ERR_DROP;
    localparam integer TERM_W = ERR_W + 2;
    localparam integer DET_W = TERM_W + 2;
    localparam integer DIFF_W = TILT_W + 1;
    localparam integer RAW_W = DIFF_W + 1;
    localparam integer SUM_W = DET_W + 2;
    localparam integer FREQ_FRAC = 8;
    localparam integer INTEG_W = FREQ_W + FREQ_FRAC;
    localparam integer PHASE_FRAC = 16;
    localparam integer FRAC_W = PHASE_FRAC + 1;
    localparam integer STEP_W = PHASE_FRAC + 2;
    localparam integer PROP_W = 16;
    localparam integer INTEG_SHIFT = 12;
    localparam integer INTEG_STEP_W = SUM_W + INTEG_SHIFT;
    localparam integer OFFSET_FRAC = 12;
    localparam integer OFFSET_W = OFFSET_FRAC + 1;
    localparam integer OFFSET_STEP_W = OFFSET_FRAC + 2;
    localparam integer SCALED_W = DET_W + OFFSET_FRAC;
    localparam integer HOLDOFF_W = 11;
    localparam integer LEAK_EXTRA = 2;
    localparam integer LEAK_W = TILT_W + LEAK_EXTRA + 1;
    localparam integer AVG_SHIFT = 12;
    localparam integer AVG_W = FREQ_W + AVG_SHIFT;

    localparam [STEP_W-1:0] ONE_CODE = 18'd65536;
    localparam [STEP_W-1:0] MINUS_CODE = 18'h30000;
    localparam [OFFSET_STEP_W-1:0] OFFSET_ONE = 14'd4096;
    localparam [OFFSET_STEP_W-1:0] OFFSET_MINUS = 14'h3000;
    localparam [PHASE_W-1:0] RETRY_CODES = 7'd32;
    localparam integer WALK_W = PHASE_W + 1;
    localparam [WALK_W-1:0] WALK_UPPER = 8'd112;
    localparam [WALK_W-1:0] WALK_LOWER = 8'd144;
    localparam [HOLDOFF_W-1:0] HOLDOFF_END = 11'd1024;

    // Pair detectors and offset loops
    reg  [     NP*DET_W-1:0] det_reg;
    reg  [     LEAK_EXTRA:0] leak_count_reg;
    reg  [   NP*PHASE_W-1:0] phase_reg;
    reg  [   NP*PHASE_W-1:0] start_reg;
    reg  [           NP-1:0] walking_reg;
    wire [           NP-1:0] walk_step;
    wire [           NP-1:0] pair_used;
    wire [           NP-1:0] offset_active;
    wire [           NP-1:1] offset_up;
    wire [           NP-1:1] offset_down;
    wire [           NP-1:0] at_upper;
    wire [           NP-1:0] at_lower;
    wire [           NP-1:0] bound_drop;
    reg  [           NP-1:0] bound_reg;
    reg  [    NP*WALK_W-1:0] walk_reg;
    wire [           NP-1:0] step_up;
    wire [           NP-1:0] step_down;
    reg  [         MU_W-1:0] ko_reg;

    // Common loop
    reg  [      INTEG_W-1:0] integ_reg;
    reg  [       FRAC_W-1:0] frac_reg;
    reg  [         MU_W-1:0] kp_reg;
    reg  [         MU_W-1:0] ki_reg;
    reg                      sat_reg;
    wire [           NP-1:0] common_pairs;
    wire [           NP-1:0] sum_pairs;
    wire [         MU_W-1:0] gain;
    wire [       FREQ_W-1:0] freq_term;
    wire                     phase_run;
    wire [     NP*SUM_W-1:0] common_terms;
    wire [        SUM_W-1:0] common_sum;
    wire                     loop_active;
    wire                     loop_adapt;
    wire                     energy_lost;
    wire                     hold;
    wire [      INTEG_W-1:0] integ_next;
    wire                     integ_sat;
    wire                     sum_sign;
    wire [        SUM_W-2:0] sum_flipped;
    wire [        SUM_W-2:0] prop_reach;
    wire                     prop_over;
    wire [       PROP_W-1:0] prop_shifted;
    wire [       PROP_W-1:0] prop_term;
    wire [ INTEG_STEP_W-1:0] integ_term;
    wire [   INTEG_STEP_W:0] integ_wide;
    wire [       STEP_W-1:0] frac_sum;
    wire                     common_up;
    wire                     common_down;
    wire [       FRAC_W-1:0] frac_next;
    wire                     unused_frac_sign;
    wire [              1:0] steered_pair;
    wire                     retry_clear;
    wire                     clear;
    reg  [        AVG_W-1:0] average_reg;
    reg                      hold_reg;
    wire [          AVG_W:0] average_diff;
    wire [        AVG_W-1:0] average_next;
    wire                     hold_start;

    genvar p;

    // Tell a legal nonzero decision, as alp_timing_product decodes it
    function nonzero;
        input [SYM_W-1:0] sym;
        begin
            nonzero = (sym == 3'b001) | (sym == 3'b111) | (sym == 3'b010) | (sym == 3'b110);
        end
    endfunction

    // Confine 100BASE-TX to the receive pair
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_used
            assign pair_used[p] = ~cfg_mode_100tx | (cfg_rx_pair == p);
        end
    endgenerate

    // Count the clocks that dither the leak of the anchor reference
    always @(posedge clk) begin
        if (!rst_n) begin
            leak_count_reg <= {(LEAK_EXTRA + 1) {1'b0}};
        end else begin
            leak_count_reg <= leak_count_reg + 1'b1;
        end
    end

    // Detect each pair's phase error with its FFE anchor
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_detector
            reg  [   SYM_W-1:0] sym_prev_reg;
            reg  [   ERR_W-1:0] err_prev_reg;
            reg  [  TILT_W-1:0] tilt_ref_reg;
            reg  [HOLDOFF_W-1:0] holdoff_reg;
            reg                 started_reg;
            wire [HOLDOFF_W-1:0] holdoff_next;
            wire                following;
            wire                leaking;
            wire [  LEAK_W-1:0] leak_wide;
            wire [  TILT_W-1:0] leak_step;
            wire [LEAK_EXTRA:0] unused_leak_bits;
            wire                anchor_enable;
            wire [   SYM_W-1:0] sym_even;
            wire [   SYM_W-1:0] sym_odd;
            wire [   ERR_W-1:0] err_even;
            wire [   ERR_W-1:0] err_odd;
            wire [  TILT_W-1:0] tilt;
            wire [4*TERM_W-1:0] terms;
            wire [         3:0] negated;
            wire [   DET_W-1:0] term_sum;
            wire [  DIFF_W-1:0] tilt_diff;
            wire [  DIFF_W-1:0] anchor;
            wire [    DIFF_W:0] anchor_shifted;
            wire                anchor_round;
            wire                anchor_on;
            wire [   RAW_W-1:0] det_raw;
            wire [   DET_W-1:0] det_anchored;
            wire [   DET_W-1:0] det_next;
            wire                unused_det_sat;
            wire [ERR_DROP-1:0] unused_even_bits;
            wire [ERR_DROP-1:0] unused_odd_bits;

            assign sym_even = dec_sym[(2*p)*SYM_W+:SYM_W];
            assign sym_odd = dec_sym[(2*p+1)*SYM_W+:SYM_W];
            assign {err_even, unused_even_bits} = eq_err[(2*p)*EQERR_W+:EQERR_W];
            assign {err_odd, unused_odd_bits} = eq_err[(2*p+1)*EQERR_W+:EQERR_W];
            assign tilt = ffe_tilt[p*TILT_W+:TILT_W];

            always @(posedge clk) begin
                sym_prev_reg <= sym_odd;
                err_prev_reg <= err_odd;
            end

            // Count the anchor hold-off from the pair's start
            assign holdoff_next = pair_start[p] ? {HOLDOFF_W{1'b0}} :
                                  (holdoff_reg == HOLDOFF_END) ? HOLDOFF_END : holdoff_reg + 1'b1;

            // Follow the tilt through a whole 100BASE-TX start as well. On long runs of one MLT-3
            // level the start's FFE moves its tilt far from the preset's, and an anchor on that
            // reference runs the common loop to its limit.
            assign following    = (offset_active[p] & (holdoff_next < HOLDOFF_END)) | bound_reg[p] |
                                  (cfg_mode_100tx & pair_used[p] & cursor_hold[p]);

            always @(posedge clk) begin
                if (!rst_n) begin
                    holdoff_reg <= {HOLDOFF_W{1'b0}};
                    started_reg <= 1'b0;
                end else begin
                    holdoff_reg <= holdoff_next;
                    started_reg <= started_reg | pair_start[p];
                end
            end

            // Leak the reference of the pair that the common loop steers while its cursor is held, by the anchor
            // term before its rounding over 8, dithered by the clock count. That pair has no offset loop and no
            // hold-off, and its start's FFE can settle at a tilt that the trained FFE shows at no code.
            assign leaking = (p == 0) & ~cfg_role_master & ~cfg_mode_100tx & cursor_hold[p];
            assign leak_wide = {{(LEAK_W - DIFF_W - 1) {anchor_shifted[DIFF_W]}}, anchor_shifted} +
                               {{(LEAK_W - LEAK_EXTRA - 1) {1'b0}}, leak_count_reg};
            assign leak_step = leak_wide[LEAK_W-1:LEAK_EXTRA+1];
            assign unused_leak_bits = leak_wide[LEAK_EXTRA:0];

            // Take the anchor reference at the start and while it follows, and leak it
            always @(posedge clk) begin
                if (!rst_n) begin
                    tilt_ref_reg <= {TILT_W{1'b0}};
                end else if (pair_start[p] || following) begin
                    tilt_ref_reg <= tilt;
                end else if (leaking) begin
                    tilt_ref_reg <= tilt_ref_reg + leak_step;
                end
            end

            // Select the error products, inverting the subtracted ones
            alp_timing_product #(
                .ERR_W(ERR_W)
            ) u_even_now (
                .err     (err_even),
                .sym     (sym_prev_reg),
                .subtract(1'b0),
                .term    (terms[0*TERM_W+:TERM_W]),
                .negated (negated[0])
            );

            alp_timing_product #(
                .ERR_W(ERR_W)
            ) u_even_prev (
                .err     (err_prev_reg),
                .sym     (sym_even),
                .subtract(1'b1),
                .term    (terms[1*TERM_W+:TERM_W]),
                .negated (negated[1])
            );

            alp_timing_product #(
                .ERR_W(ERR_W)
            ) u_odd_now (
                .err     (err_odd),
                .sym     (sym_even),
                .subtract(1'b0),
                .term    (terms[2*TERM_W+:TERM_W]),
                .negated (negated[2])
            );

            alp_timing_product #(
                .ERR_W(ERR_W)
            ) u_odd_prev (
                .err     (err_even),
                .sym     (sym_odd),
                .subtract(1'b1),
                .term    (terms[3*TERM_W+:TERM_W]),
                .negated (negated[3])
            );

            // Shift the tilt change with one more bit, which becomes the rounding bit of the anchor.
            // A floored anchor would bias the lock by about one code.
            assign tilt_diff = {tilt[TILT_W-1], tilt} - {tilt_ref_reg[TILT_W-1], tilt_ref_reg};
            assign anchor_shifted = $unsigned($signed({tilt_diff, 1'b0}) >>> ka);

            // Drop the anchor in a clock whose decisions are both zero. Once the far end goes silent the
            // Mueller-Muller terms vanish, and the anchor alone would drive the integral term until energy
            // detect holds the loop.
            assign anchor_on = nonzero(sym_even) | nonzero(sym_odd);

            // Keep the anchor off until the clock after the first start and while the reference follows
            assign anchor_enable = anchor_on & started_reg & ~pair_start[p] & ~following;
            assign anchor = anchor_shifted[DIFF_W:1];
            assign anchor_round = anchor_shifted[0];

            // Add the four terms and the ones of the inverted terms, exact in DET_W bits
            assign term_sum = {{2{terms[1*TERM_W-1]}}, terms[0*TERM_W +: TERM_W]} +
                              {{2{terms[2*TERM_W-1]}}, terms[1*TERM_W +: TERM_W]} +
                              {{2{terms[3*TERM_W-1]}}, terms[2*TERM_W +: TERM_W]} +
                              {{2{terms[4*TERM_W-1]}}, terms[3*TERM_W +: TERM_W]} +
                              {{(DET_W - 3) {1'b0}}, {2'b00, negated[0]} + {2'b00, negated[1]} +
                                                     {2'b00, negated[2]} + {2'b00, negated[3]}};

            // Add the rounded anchor and saturate once
            assign det_raw = {{(RAW_W - DET_W) {term_sum[DET_W-1]}}, term_sum} + {anchor[DIFF_W-1], anchor} +
                             {{(RAW_W - 1) {1'b0}}, anchor_round};

            alp_afe_clamp #(
                .IN_W (RAW_W),
                .OUT_W(DET_W)
            ) u_det_clamp (
                .value    (det_raw),
                .clamped  (det_anchored),
                .saturated(unused_det_sat)
            );

            // Select the anchored sum last, because the anchor's enable comes late from the
            // sequencer's offset-loop control. Without the anchor the sum needs no clamp.
            assign det_next = anchor_enable ? det_anchored : term_sum;

            always @(posedge clk) begin
                det_reg[p*DET_W+:DET_W] <= det_next;
            end
        end
    endgenerate

    // Register the loop gains, which arrive late through the sequencer's gear selection
    always @(posedge clk) begin
        kp_reg <= kp;
        ki_reg <= ki;
        ko_reg <= ko;
    end

    // Sum the pairs that passed and are not acquiring. In master role the same path carries the
    // offset loop of code A, to save that loop's own fraction and scaler.
    assign common_pairs = common_mask & ~offset_run & pair_used & {NP{~cfg_role_master}};
    assign sum_pairs    = common_pairs | {{(NP - 1) {1'b0}}, offset_active[0]};

    generate
        for (p = 0; p < NP; p = p + 1) begin : g_common
            assign common_terms[p*SUM_W+:SUM_W] = sum_pairs[p] ?
                {{(SUM_W - DET_W) {det_reg[p*DET_W+DET_W-1]}}, det_reg[p*DET_W+:DET_W]} : {SUM_W{1'b0}};
        end
    endgenerate

    assign common_sum = common_terms[0*SUM_W+:SUM_W] + common_terms[1*SUM_W+:SUM_W] +
                        common_terms[2*SUM_W+:SUM_W] + common_terms[3*SUM_W+:SUM_W];

    // Run the common loop in slave role only
    assign loop_active = loop_run & ~cfg_role_master;
    assign energy_lost = |(common_pairs & ~energy_det);
    assign hold        = ~cfg_role_master & (loop_hold | energy_lost);
    assign loop_adapt  = loop_active & ~hold;
    // A held loop turns the phase at its frequency even with loop_run low, because in W2 the slave
    // transmits on this clock while the master is silent and trains on it
    assign phase_run   = loop_active | offset_active[0] | (loop_hold & ~cfg_role_master);
    assign gain        = cfg_role_master ? ko_reg : kp_reg;
    assign freq_term   = cfg_role_master ? {FREQ_W{1'b0}} : loop_freq;

    // Clear the common loop in a cleared attempt's quiet and on a retry of its pair in slave role, so a
    // failed start leaves no run-off frequency. The step of code A from this clock's update is still taken.
    assign steered_pair = cfg_mode_100tx ? cfg_rx_pair : 2'd0;
    assign retry_clear  = ~cfg_role_master & pair_retry[steered_pair] & ~pair_start[steered_pair];
    assign clear        = loop_clear | retry_clear;

    // Scale the sum by the proportional gain, a left shift by 16 - kp. Only the low 16 bits are
    // shifted. The product saturates when a sum bit that lands at 15 or above differs from the sign,
    // or at kp 0 when the sum is negative, because a shifted-in zero then lands at bit 15.
    assign sum_sign     = common_sum[SUM_W-1];
    assign sum_flipped  = common_sum[SUM_W-2:0] ^ {(SUM_W - 1) {sum_sign}};
    assign prop_shifted = {sum_sign, common_sum, 1'b0} << (~gain);

    generate
        for (p = 0; p < SUM_W - 1; p = p + 1) begin : g_prop_reach
            localparam [MU_W:0] REACH_KP = p + 1;

            assign prop_reach[p] = {1'b0, gain} <= REACH_KP;
        end
    endgenerate

    assign prop_over = (|(sum_flipped & prop_reach)) | (sum_sign & (gain == {MU_W{1'b0}}));
    assign prop_term = prop_over ? {sum_sign, {(PROP_W - 1) {~sum_sign}}} : prop_shifted;

    // Integrate the sum
    assign integ_term = $unsigned($signed({common_sum, {INTEG_SHIFT{1'b0}}}) >>> ki_reg);
    assign integ_wide = {{(INTEG_STEP_W + 1 - INTEG_W) {integ_reg[INTEG_W-1]}}, integ_reg} +
                        {integ_term[INTEG_STEP_W-1], integ_term};

    alp_afe_clamp #(
        .IN_W (INTEG_STEP_W + 1),
        .OUT_W(INTEG_W)
    ) u_integ_clamp (
        .value    (integ_wide),
        .clamped  (integ_next),
        .saturated(integ_sat)
    );

    assign loop_freq = integ_reg[INTEG_W-1:FREQ_FRAC];

    // Advance the phase register and step code A past one code
    assign frac_sum  = {frac_reg[FRAC_W-1], frac_reg} +
                       {{(STEP_W - FREQ_W) {freq_term[FREQ_W-1]}}, freq_term} +
                       (hold ? {STEP_W{1'b0}} : {{(STEP_W - PROP_W) {prop_term[PROP_W-1]}}, prop_term});
    assign common_up = ($signed(frac_sum) >= $signed(ONE_CODE));
    assign common_down = ($signed(frac_sum) <= $signed(MINUS_CODE));
    assign {unused_frac_sign, frac_next} = common_up ? frac_sum - ONE_CODE :
                                           common_down ? frac_sum + ONE_CODE : frac_sum;

    // Average loop_freq over about 4,096 adapting clocks
    assign average_diff = {loop_freq[FREQ_W-1], loop_freq, {AVG_SHIFT{1'b0}}} - {average_reg[AVG_W-1], average_reg};
    assign average_next = average_reg + {{(AVG_SHIFT - 1) {average_diff[AVG_W]}}, average_diff[AVG_W:AVG_SHIFT]};

    // Hold at the average rather than at the last value, because the integral term of a running loop
    // wanders by about 10 LSBs, which the slave's held clock would turn into 20 codes of drift over W2
    assign hold_start = loop_hold & ~hold_reg & ~cfg_role_master;

    always @(posedge clk) begin
        if (!rst_n) begin
            hold_reg    <= 1'b0;
            average_reg <= {AVG_W{1'b0}};
        end else begin
            hold_reg <= loop_hold;
            if (held_load) begin
                average_reg <= {held_freq, {AVG_SHIFT{1'b0}}};
            end else if (clear) begin
                average_reg <= {AVG_W{1'b0}};
            end else if (loop_adapt) begin
                average_reg <= average_next;
            end
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            integ_reg <= {INTEG_W{1'b0}};
            frac_reg  <= {FRAC_W{1'b0}};
        end else if (held_load) begin
            integ_reg <= {held_freq, {FREQ_FRAC{1'b0}}};
            frac_reg  <= {FRAC_W{1'b0}};
        end else if (clear) begin
            integ_reg <= {INTEG_W{1'b0}};
            frac_reg  <= {FRAC_W{1'b0}};
        end else begin
            if (hold_start) begin
                integ_reg <= average_reg[AVG_W-1-:INTEG_W];
            end else if (loop_adapt) begin
                integ_reg <= integ_next;
            end
            if (pair_start[0] && cfg_role_master) begin
                frac_reg <= {FRAC_W{1'b0}};
            end else if (phase_run) begin
                frac_reg <= frac_next;
            end
        end
    end

    // Offset loops of codes B to D
    assign offset_active[0] = offset_run[0] & pair_used[0] & cfg_role_master;

    generate
        for (p = 1; p < NP; p = p + 1) begin : g_offset
            reg  [     OFFSET_W-1:0] offset_reg;
            wire [     SCALED_W-1:0] scaled;
            wire [     OFFSET_W-1:0] increment;
            wire                     unused_increment_sat;
            wire [OFFSET_STEP_W-1:0] offset_sum;
            wire [     OFFSET_W-1:0] offset_next;
            wire                     unused_offset_sign;
            wire                     crossed_up;
            wire                     crossed_down;

            assign offset_active[p] = offset_run[p] & pair_used[p];

            // Scale the detector by 2^(12 - ko), keeping the increment below one code
            assign scaled = $unsigned($signed({det_reg[p*DET_W+:DET_W], {OFFSET_FRAC{1'b0}}}) >>> ko_reg);

            alp_afe_clamp #(
                .IN_W (SCALED_W),
                .OUT_W(OFFSET_W)
            ) u_increment_clamp (
                .value    (scaled),
                .clamped  (increment),
                .saturated(unused_increment_sat)
            );

            assign offset_sum = {offset_reg[OFFSET_W-1], offset_reg} + {increment[OFFSET_W-1], increment};
            assign crossed_up = ($signed(offset_sum) >= $signed(OFFSET_ONE));
            assign crossed_down = ($signed(offset_sum) <= $signed(OFFSET_MINUS));
            assign {unused_offset_sign, offset_next} = crossed_up ? offset_sum - OFFSET_ONE :
                                                       crossed_down ? offset_sum + OFFSET_ONE : offset_sum;

            // Drop a step past the bound of the walk, and let the fraction still lose it
            assign offset_up[p] = crossed_up & ~at_upper[p];
            assign offset_down[p] = crossed_down & ~at_lower[p];
            assign bound_drop[p] = offset_active[p] & ((crossed_up & at_upper[p]) |
                                                       (crossed_down & at_lower[p]));

            always @(posedge clk) begin
                if (!rst_n) begin
                    offset_reg <= {OFFSET_W{1'b0}};
                end else if (held_load || pair_start[p]) begin
                    offset_reg <= {OFFSET_W{1'b0}};
                end else if (offset_active[p]) begin
                    offset_reg <= offset_next;
                end
            end
        end
    endgenerate

    // Bound code A's offset loop in master role as the others
    assign bound_drop[0] = offset_active[0] & ((common_up & at_upper[0]) | (common_down & at_lower[0]));

    // Take the anchor reference again in the clock after a step dropped at the bound. A reference that the
    // trained FFE never reaches at any code would otherwise hold the anchor against the bound.
    always @(posedge clk) begin
        if (!rst_n) begin
            bound_reg <= {NP{1'b0}};
        end else begin
            bound_reg <= bound_drop;
        end
    end

    // Pick the loop that steps each code
    assign step_up   = {offset_active[NP-1:1] & offset_up[NP-1:1],
                        phase_run & common_up & ~(offset_active[0] & at_upper[0])};
    assign step_down = {offset_active[NP-1:1] & offset_down[NP-1:1],
                        phase_run & common_down & ~(offset_active[0] & at_lower[0])};

    // Step, walk or load each code
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_code
            wire [PHASE_W-1:0] code;
            wire [PHASE_W-1:0] start;
            wire [ WALK_W-1:0] walk;

            assign code = phase_reg[p*PHASE_W+:PHASE_W];
            assign start = start_reg[p*PHASE_W+:PHASE_W];
            assign walk_step[p] = walking_reg[p] & (code != start);

            // Count the offset loop's steps since the pair's start, up to 112 either way
            assign walk = walk_reg[p*WALK_W+:WALK_W];
            assign at_upper[p] = walk == WALK_UPPER;
            assign at_lower[p] = walk == WALK_LOWER;

            always @(posedge clk) begin
                if (!rst_n) begin
                    walk_reg[p*WALK_W+:WALK_W] <= {WALK_W{1'b0}};
                end else if (pair_start[p]) begin
                    walk_reg[p*WALK_W+:WALK_W] <= {WALK_W{1'b0}};
                end else if (offset_active[p] && !walk_step[p] && step_up[p]) begin
                    walk_reg[p*WALK_W+:WALK_W] <= walk + 1'b1;
                end else if (offset_active[p] && !walk_step[p] && step_down[p]) begin
                    walk_reg[p*WALK_W+:WALK_W] <= walk - 1'b1;
                end
            end

            // Walk the code forward to 0 through a core reset, because in slave role a jump of code A would
            // shorten a clock in which the register file runs. Only a reset of both domains sets it at once.
            always @(posedge clk) begin
                if (!full_rst_n) begin
                    phase_reg[p*PHASE_W+:PHASE_W] <= {PHASE_W{1'b0}};
                end else if (!rst_n) begin
                    phase_reg[p*PHASE_W+:PHASE_W] <= code + {{(PHASE_W - 1) {1'b0}}, code != {PHASE_W{1'b0}}};
                end else if (walk_step[p] || step_up[p]) begin
                    phase_reg[p*PHASE_W+:PHASE_W] <= code + 1'b1;
                end else if (step_down[p]) begin
                    phase_reg[p*PHASE_W+:PHASE_W] <= code - 1'b1;
                end
            end

            // Keep the start code, which a retry moves a quarter symbol on before the code walks there.
            // A held load walks to its code as well, because the AFE takes one step per clock at most.
            always @(posedge clk) begin
                if (!rst_n) begin
                    start_reg[p*PHASE_W+:PHASE_W] <= {PHASE_W{1'b0}};
                    walking_reg[p]                <= 1'b1;
                end else if (held_load) begin
                    start_reg[p*PHASE_W+:PHASE_W] <= held_phase[p*PHASE_W+:PHASE_W];
                    walking_reg[p]                <= 1'b1;
                end else if (pair_start[p]) begin
                    start_reg[p*PHASE_W+:PHASE_W] <= code;
                    walking_reg[p]                <= 1'b0;
                end else if (pair_retry[p]) begin
                    start_reg[p*PHASE_W+:PHASE_W] <= start + RETRY_CODES;
                    walking_reg[p]                <= 1'b1;
                end else begin
                    walking_reg[p] <= walk_step[p];
                end
            end
        end
    endgenerate

    // Flag saturation of the integral term
    always @(posedge clk) begin
        if (!rst_n) begin
            sat_reg <= 1'b0;
        end else begin
            sat_reg <= loop_adapt & integ_sat;
        end
    end

    assign phase_code   = phase_reg;
    assign code_walking = walk_step;
    assign sat_event    = sat_reg;

endmodule
