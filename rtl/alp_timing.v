// Timing recovery

`include "alp_defines.vh"

module alp_timing (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire                                 cfg_role_master,
    input  wire                                 cfg_mode_100tx,
    input  wire [             `ALP_TIMER_W-1:0] cfg_t_dwell,
    input  wire [`ALP_PAIRS*2*`ALP_FFE_X_W-1:0] ffe_x,
    input  wire [  `ALP_PAIRS*2*`ALP_SYM_W-1:0] dec_sym,
    input  wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0] eq_err,
    input  wire [                `ALP_MU_W-1:0] kp,
    input  wire [                `ALP_MU_W-1:0] ki,
    input  wire                                 search_start,
    input  wire                                 loop_run,
    input  wire                                 loop_hold,
    input  wire [                `ALP_PAIRS-1:0] det_mask,
    input  wire [                `ALP_PAIRS-1:0] energy_det,
    input  wire                                 held_load,
    input  wire [  `ALP_PAIRS*`ALP_PHASE_W-1:0] held_phase,
    input  wire [              `ALP_FREQ_W-1:0] held_freq,
    output wire                                 search_done,
    output wire [  `ALP_PAIRS*`ALP_PHASE_W-1:0] phase_code,
    output wire [              `ALP_FREQ_W-1:0] loop_freq,
    output wire                                 sat_event
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer PHASE_W = `ALP_PHASE_W;
    localparam integer X_W = `ALP_FFE_X_W;
    localparam integer SYM_W = `ALP_SYM_W;
    localparam integer EQERR_W = `ALP_EQERR_W;
    localparam integer TIMER_W = `ALP_TIMER_W;
    localparam integer FREQ_W = `ALP_FREQ_W;
    localparam integer ERR_DROP = 4;
    localparam integer ERR_W = EQERR_W - ERR_DROP;
    localparam integer TERM_W = ERR_W + 2;
    localparam integer PAIR_DET_W = TERM_W + 2;
    localparam integer DET_W = PAIR_DET_W + 2;
    localparam integer FREQ_FRAC = 8;
    localparam integer INTEG_W = FREQ_W + FREQ_FRAC;
    localparam integer PHASE_FRAC = 16;
    localparam integer FRAC_W = PHASE_FRAC + 1;
    localparam integer STEP_W = PHASE_FRAC + 2;
    localparam integer MAG_W = X_W - 1;
    localparam integer ENERGY_W = 20;
    localparam integer ENERGY_DROP = 2;
    localparam integer PROP_W = 16;
    localparam integer INTEG_SHIFT = 12;
    localparam integer INTEG_STEP_W = DET_W + INTEG_SHIFT;

    localparam [TIMER_W-1:0] SETTLE_LAST = 16'd31;
    localparam [PHASE_W-1:0] CODE_LAST = 7'd127;
    localparam [STEP_W-1:0] ONE_CODE = 18'd65536;
    localparam [STEP_W-1:0] MINUS_CODE = 18'h30000;

    // Search states
    localparam [1:0] SR_IDLE = 2'd0;
    localparam [1:0] SR_SETTLE = 2'd1;
    localparam [1:0] SR_DWELL = 2'd2;
    localparam [1:0] SR_EVAL = 2'd3;

    // Search control
    reg  [              1:0] search_state_reg;
    reg  [      TIMER_W-1:0] search_count_reg;
    reg  [      PHASE_W-1:0] search_code_reg;
    reg  [           NP-1:0] search_pairs_reg;
    wire [           NP-1:0] searched;
    reg                      search_done_reg;
    wire                     searching;
    wire [        TIMER_W:0] count_step;
    wire                     dwell_last;
    wire [           NP-1:0] search_pairs;
    wire [           NP-1:0] energy_sat;
    wire [           NP-1:0] energy_better;

    // Codes and loop state
    reg  [   NP*PHASE_W-1:0] phase_reg;
    reg  [      INTEG_W-1:0] integ_reg;
    reg  [       FRAC_W-1:0] frac_reg;
    reg  [        DET_W-1:0] det_reg;
    reg  [    `ALP_MU_W-1:0] kp_reg;
    reg  [    `ALP_MU_W-1:0] ki_reg;
    reg                      sat_reg;
    wire [           NP-1:0] det_pairs;
    wire [NP*PAIR_DET_W-1:0] pair_det;
    wire [        DET_W-1:0] det_sum;
    wire                     loop_active;
    wire                     loop_adapt;
    wire                     energy_lost;
    wire                     hold;
    wire [      INTEG_W-1:0] integ_next;
    wire                     integ_sat;
    wire                     det_sign;
    wire [        DET_W-2:0] det_flipped;
    wire [        DET_W-2:0] prop_reach;
    wire                     prop_over;
    wire [       PROP_W-1:0] prop_shifted;
    wire [       PROP_W-1:0] prop_term;
    wire [ INTEG_STEP_W-1:0] integ_term;
    wire [   INTEG_STEP_W:0] integ_wide;
    wire [       STEP_W-1:0] frac_sum;
    wire                     step_up;
    wire                     step_down;
    wire [       FRAC_W-1:0] frac_next;
    wire                     unused_frac_sign;
    wire [      PHASE_W-1:0] code_a;

    genvar p;

    // Search all pairs in master mode, B to D where code A is steered
    assign search_pairs = (cfg_role_master & ~cfg_mode_100tx) ? 4'b1111 : 4'b1110;

    // Pair A is searched only while it is not the steered code
    assign searched = {search_pairs_reg[NP-1:1], search_pairs_reg[0] & cfg_role_master & ~cfg_mode_100tx};
    assign searching = (search_state_reg != SR_IDLE);
    assign count_step = {1'b0, search_count_reg} + 1'b1;
    assign dwell_last = count_step >= {1'b0, cfg_t_dwell};

    // Step through pairs and codes, settle and dwell
    always @(posedge clk) begin
        if (!rst_n) begin
            search_state_reg <= SR_IDLE;
            search_count_reg <= {TIMER_W{1'b0}};
            search_code_reg  <= {PHASE_W{1'b0}};
            search_pairs_reg <= {NP{1'b0}};
            search_done_reg  <= 1'b0;
        end else if (held_load) begin
            search_state_reg <= SR_IDLE;
            search_done_reg  <= 1'b1;
        end else if (search_start) begin
            search_state_reg <= SR_SETTLE;
            search_count_reg <= {TIMER_W{1'b0}};
            search_code_reg  <= {PHASE_W{1'b0}};
            search_pairs_reg <= search_pairs;
            search_done_reg  <= 1'b0;
        end else begin
            case (search_state_reg)
                SR_SETTLE: begin
                    if (search_count_reg == SETTLE_LAST) begin
                        search_count_reg <= {TIMER_W{1'b0}};
                        search_state_reg <= SR_DWELL;
                    end else begin
                        search_count_reg <= count_step[TIMER_W-1:0];
                    end
                end
                SR_DWELL: begin
                    if (dwell_last) begin
                        search_count_reg <= {TIMER_W{1'b0}};
                        search_state_reg <= SR_EVAL;
                    end else begin
                        search_count_reg <= count_step[TIMER_W-1:0];
                    end
                end
                SR_EVAL: begin
                    search_code_reg <= search_code_reg + 7'd1;
                    if (search_code_reg != CODE_LAST) begin
                        search_state_reg <= SR_SETTLE;
                    end else begin
                        search_state_reg <= SR_IDLE;
                        search_done_reg  <= 1'b1;
                    end
                end
                default: begin
                    search_state_reg <= SR_IDLE;
                end
            endcase
        end
    end

    // Accumulate each pair's energy and keep its running maximum
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_energy
            reg  [   ENERGY_W-1:0] energy_reg;
            reg  [   ENERGY_W-1:0] best_reg;
            wire [        X_W-1:0] x_even;
            wire [        X_W-1:0] x_odd;
            wire [      MAG_W-1:0] mag_even;
            wire [      MAG_W-1:0] mag_odd;
            wire [        MAG_W:0] mag_sum;
            wire [ENERGY_DROP-1:0] unused_mag_bits;
            wire [     ENERGY_W:0] energy_sum;

            assign x_even = ffe_x[(2*p)*X_W+:X_W];
            assign x_odd = ffe_x[(2*p+1)*X_W+:X_W];

            // Take one's complement magnitudes
            assign mag_even = x_even[MAG_W-1:0] ^ {MAG_W{x_even[X_W-1]}};
            assign mag_odd = x_odd[MAG_W-1:0] ^ {MAG_W{x_odd[X_W-1]}};
            assign mag_sum = {1'b0, mag_even} + {1'b0, mag_odd};

            // Drop the two low bits of the sum, which the dwell averages anyway
            assign energy_sum = {1'b0, energy_reg} +
                                {{(ENERGY_W + ENERGY_DROP - MAG_W) {1'b0}}, mag_sum[MAG_W:ENERGY_DROP]};
            assign unused_mag_bits = mag_sum[ENERGY_DROP-1:0];
            assign energy_sat[p] = (search_state_reg == SR_DWELL) & searched[p] & energy_sum[ENERGY_W];
            assign energy_better[p] = (search_state_reg == SR_EVAL) & searched[p] & (energy_reg > best_reg);

            always @(posedge clk) begin
                if (search_state_reg == SR_SETTLE) begin
                    energy_reg <= {ENERGY_W{1'b0}};
                end else if (search_state_reg == SR_DWELL) begin
                    energy_reg <= energy_sum[ENERGY_W] ? {ENERGY_W{1'b1}} : energy_sum[ENERGY_W-1:0];
                end
            end

            always @(posedge clk) begin
                if (search_start) begin
                    best_reg <= {ENERGY_W{1'b0}};
                end else if (energy_better[p]) begin
                    best_reg <= energy_reg;
                end
            end
        end
    endgenerate

    // Mueller-Muller detector per pair, over the pairs that the sequencer includes
    assign det_pairs = det_mask;

    generate
        for (p = 0; p < NP; p = p + 1) begin : g_detector
            reg  [     SYM_W-1:0] sym_prev_reg;
            reg  [     ERR_W-1:0] err_prev_reg;
            wire [     SYM_W-1:0] sym_even;
            wire [     SYM_W-1:0] sym_odd;
            wire [     ERR_W-1:0] err_even;
            wire [     ERR_W-1:0] err_odd;
            wire [  4*TERM_W-1:0] terms;
            wire [           3:0] negated;
            wire [PAIR_DET_W-1:0] term_sum;
            wire [  ERR_DROP-1:0] unused_even_bits;
            wire [  ERR_DROP-1:0] unused_odd_bits;

            assign sym_even = dec_sym[(2*p)*SYM_W+:SYM_W];
            assign sym_odd = dec_sym[(2*p+1)*SYM_W+:SYM_W];
            assign {err_even, unused_even_bits} = eq_err[(2*p)*EQERR_W+:EQERR_W];
            assign {err_odd, unused_odd_bits} = eq_err[(2*p+1)*EQERR_W+:EQERR_W];

            always @(posedge clk) begin
                sym_prev_reg <= sym_odd;
                err_prev_reg <= err_odd;
            end

            // Select the error products; the subtracted ones are inverted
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

            // Add the four terms and the ones of the inverted terms
            assign term_sum = {{2{terms[1*TERM_W-1]}}, terms[0*TERM_W +: TERM_W]} +
                              {{2{terms[2*TERM_W-1]}}, terms[1*TERM_W +: TERM_W]} +
                              {{2{terms[3*TERM_W-1]}}, terms[2*TERM_W +: TERM_W]} +
                              {{2{terms[4*TERM_W-1]}}, terms[3*TERM_W +: TERM_W]} +
                              {{(PAIR_DET_W - 3) {1'b0}}, {2'b00, negated[0]} + {2'b00, negated[1]} +
                                                          {2'b00, negated[2]} + {2'b00, negated[3]}};

            assign pair_det[p*PAIR_DET_W+:PAIR_DET_W] = det_pairs[p] ? term_sum : {PAIR_DET_W{1'b0}};
        end
    endgenerate

    // Sum the included pairs
    assign det_sum = {{(DET_W - PAIR_DET_W) {pair_det[PAIR_DET_W-1]}}, pair_det[PAIR_DET_W-1:0]} +
                     {{(DET_W - PAIR_DET_W) {pair_det[2*PAIR_DET_W-1]}}, pair_det[2*PAIR_DET_W-1:PAIR_DET_W]} +
                     {{(DET_W - PAIR_DET_W) {pair_det[3*PAIR_DET_W-1]}}, pair_det[3*PAIR_DET_W-1:2*PAIR_DET_W]} +
                     {{(DET_W - PAIR_DET_W) {pair_det[4*PAIR_DET_W-1]}}, pair_det[4*PAIR_DET_W-1:3*PAIR_DET_W]};

    always @(posedge clk) begin
        det_reg <= det_sum;
    end

    // Register the loop gains, which arrive late through the sequencer's gear selection
    always @(posedge clk) begin
        kp_reg <= kp;
        ki_reg <= ki;
    end

    // Loop filter
    assign loop_active = loop_run & (~cfg_role_master | cfg_mode_100tx);
    assign energy_lost = |(det_mask & ~energy_det);
    assign hold        = loop_hold | energy_lost;
    assign loop_adapt  = loop_active & ~hold;

    // Scale the detector by the proportional gain, a left shift by 16 - kp. Only the low 16 bits are
    // shifted. The product saturates when a detector bit that lands at 15 or above differs from the sign,
    // or at kp 0 when the detector is negative, because a shifted-in zero then lands at bit 15.
    assign det_sign     = det_reg[DET_W-1];
    assign det_flipped  = det_reg[DET_W-2:0] ^ {(DET_W - 1) {det_sign}};
    assign prop_shifted = {det_sign, det_reg, 1'b0} << (~kp_reg);

    generate
        for (p = 0; p < DET_W - 1; p = p + 1) begin : g_prop_reach
            localparam [`ALP_MU_W:0] REACH_KP = p + 1;

            assign prop_reach[p] = {1'b0, kp_reg} <= REACH_KP;
        end
    endgenerate

    assign prop_over = (|(det_flipped & prop_reach)) | (det_sign & (kp_reg == {`ALP_MU_W{1'b0}}));
    assign prop_term = prop_over ? {det_sign, {(PROP_W - 1) {~det_sign}}} : prop_shifted;

    // Integrate the detector
    assign integ_term = $unsigned($signed({det_reg, {INTEG_SHIFT{1'b0}}}) >>> ki_reg);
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

    // Advance the phase register and step the code past one code
    assign frac_sum  = {frac_reg[FRAC_W-1], frac_reg} +
                       {{(STEP_W - FREQ_W) {loop_freq[FREQ_W-1]}}, loop_freq} +
                       (hold ? {STEP_W{1'b0}} : {{(STEP_W - PROP_W) {prop_term[PROP_W-1]}}, prop_term});
    assign step_up = ($signed(frac_sum) >= $signed(ONE_CODE));
    assign step_down = ($signed(frac_sum) <= $signed(MINUS_CODE));
    assign {unused_frac_sign, frac_next} = step_up ? frac_sum - ONE_CODE : step_down ? frac_sum + ONE_CODE : frac_sum;
    assign code_a = phase_reg[PHASE_W-1:0];

    always @(posedge clk) begin
        if (!rst_n) begin
            integ_reg <= {INTEG_W{1'b0}};
            frac_reg  <= {FRAC_W{1'b0}};
        end else if (held_load) begin
            integ_reg <= {held_freq, {FREQ_FRAC{1'b0}}};
            frac_reg  <= {FRAC_W{1'b0}};
        end else if (loop_active) begin
            if (!hold) begin
                integ_reg <= integ_next;
            end
            frac_reg <= frac_next;
        end
    end

    // Step the pair A code with the loop
    always @(posedge clk) begin
        if (!rst_n) begin
            phase_reg[PHASE_W-1:0] <= {PHASE_W{1'b0}};
        end else if (held_load) begin
            phase_reg[PHASE_W-1:0] <= held_phase[PHASE_W-1:0];
        end else if (search_start && search_pairs[0]) begin
            phase_reg[PHASE_W-1:0] <= {PHASE_W{1'b0}};
        end else if (energy_better[0]) begin
            phase_reg[PHASE_W-1:0] <= search_code_reg;
        end else if (loop_active && (step_up || step_down)) begin
            phase_reg[PHASE_W-1:0] <= step_up ? code_a + 7'd1 : code_a - 7'd1;
        end
    end

    // Keep the best codes of pairs B to D
    generate
        for (p = 1; p < NP; p = p + 1) begin : g_code
            always @(posedge clk) begin
                if (!rst_n) begin
                    phase_reg[p*PHASE_W+:PHASE_W] <= {PHASE_W{1'b0}};
                end else if (held_load) begin
                    phase_reg[p*PHASE_W+:PHASE_W] <= held_phase[p*PHASE_W+:PHASE_W];
                end else if (search_start) begin
                    phase_reg[p*PHASE_W+:PHASE_W] <= {PHASE_W{1'b0}};
                end else if (energy_better[p]) begin
                    phase_reg[p*PHASE_W+:PHASE_W] <= search_code_reg;
                end
            end
        end
    endgenerate

    // Show the searched code while a search runs
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_output
            assign phase_code[p*PHASE_W +: PHASE_W] =
                (searching && searched[p]) ? search_code_reg : phase_reg[p*PHASE_W +: PHASE_W];
        end
    endgenerate

    // Flag saturation
    always @(posedge clk) begin
        if (!rst_n) begin
            sat_reg <= 1'b0;
        end else begin
            sat_reg <= (loop_adapt & integ_sat) | (|energy_sat);
        end
    end

    assign search_done = search_done_reg;
    assign sat_event   = sat_reg;

endmodule
