// Equalizer acquisition steps and check

`include "alp_defines.vh"

module alp_seq_acq #(
    parameter integer BUILD_T = 0
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                          3:0] cfg_check_log2,
    input  wire [                          3:0] cfg_zero_band,
    input  wire [                          3:0] cfg_retries,
    input  wire [                          3:0] cfg_dd_windows,
    input  wire [       `ALP_ACQ_THRESH_W-1:0] cfg_check_thresh,
    input  wire                                 zero_upper,
    input  wire [               `ALP_PAIRS-1:0] used_pairs,
    input  wire [               `ALP_PAIRS-1:0] lead_pair,
    input  wire                                 run,
    input  wire                                 all_pairs,
    input  wire                                 held,
    input  wire                                 freeze,
    input  wire [               `ALP_PAIRS-1:0] code_walking,
    input  wire [               `ALP_PAIRS-1:0] level_far,
    input  wire [  `ALP_PAIRS*2*`ALP_SYM_W-1:0] dec_sym,
    input  wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0] eq_err,
    output wire [               `ALP_PAIRS-1:0] pair_adapt,
    output wire [               `ALP_PAIRS-1:0] pair_clear,
    output wire [               `ALP_PAIRS-1:0] canc_clear,
    output wire [               `ALP_PAIRS-1:0] cursor_hold,
    output wire [               `ALP_PAIRS-1:0] pair_start,
    output wire [               `ALP_PAIRS-1:0] pair_retry,
    output wire [               `ALP_PAIRS-1:0] offset_run,
    output wire [               `ALP_PAIRS-1:0] common_mask,
    output wire [               `ALP_PAIRS-1:0] offset_run_ungated,
    output wire [               `ALP_PAIRS-1:0] common_mask_ungated,
    output wire                                 lead_live,
    output wire [               `ALP_PAIRS-1:0] active,
    output wire [               `ALP_PAIRS-1:0] passed,
    output wire [               `ALP_PAIRS-1:0] clear_fresh,
    output wire [               `ALP_PAIRS-1:0] preset_far,
    output wire                                 done,
    output wire                                 failed,
    output wire [                          3:0] retries
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer SYM_W = `ALP_SYM_W;
    localparam integer ERR_W = `ALP_EQERR_W;
    localparam integer TH_W = `ALP_ACQ_THRESH_W;
    localparam integer WIN_LOG2_MAX = 15;
    localparam integer MAG_W = 5;
    localparam integer SQ_W = 2 * MAG_W;
    localparam integer POWER_W = SQ_W + WIN_LOG2_MAX;
    localparam integer ZERO_W = WIN_LOG2_MAX + 2;
    localparam integer MAG_DROP = 3;

    // Pair states
    localparam [1:0] PS_IDLE = 2'd0;
    localparam [1:0] PS_CLEAR = 2'd1;
    localparam [1:0] PS_TRAIN = 2'd2;
    localparam [1:0] PS_PASS = 2'd3;

    // Phases of the start
    localparam [1:0] PH_IDLE = 2'd0;
    localparam [1:0] PH_LEAD = 2'd1;
    localparam [1:0] PH_OTHERS = 2'd2;

    reg  [     WIN_LOG2_MAX-1:0] prescale_reg;
    reg                          window_end_reg;
    reg  [             NP*2-1:0] pair_state_reg;
    reg  [             NP*4-1:0] pair_windows_reg;
    reg  [               NP-1:0] cleared_reg;
    reg  [               NP-1:0] start_reg;
    reg  [               NP-1:0] retry_reg;
    reg  [               NP-1:0] far_reg;
    reg  [                  1:0] phase_reg;
    reg  [                  3:0] retries_reg;
    reg                          failed_reg;
    reg  [               NP-1:0] fresh_reg;
    reg  [                  1:0] clear_age_reg;

    wire [     WIN_LOG2_MAX-1:0] window_mask;
    wire                         window_tick;
    wire [          POWER_W-1:0] check_limit;
    wire [           ZERO_W-1:0] zero_half;
    wire [           ZERO_W-1:0] zero_band;
    wire [                  3:0] check_log2;
    wire [               NP-1:0] power_check;
    wire [               NP-1:0] zeros_ok;
    wire [               NP-1:0] others;
    wire [               NP-1:0] offset_pairs;

    genvar p;

    // Limit the window to 2^4 to 2^15 clocks
    assign check_log2 = (cfg_check_log2 < 4'd4) ? 4'd4 : cfg_check_log2;

    // Find the window ends
    assign window_mask = ~({WIN_LOG2_MAX{1'b1}} << check_log2);
    assign window_tick = (prescale_reg & window_mask) == window_mask;

    always @(posedge clk) begin
        if (!rst_n) begin
            prescale_reg   <= {WIN_LOG2_MAX{1'b0}};
            window_end_reg <= 1'b0;
        end else begin
            prescale_reg   <= prescale_reg + 1'b1;
            window_end_reg <= window_tick;
        end
    end

    // Scale the limits to the window length
    assign check_limit = {{(POWER_W - TH_W) {1'b0}}, cfg_check_thresh} << check_log2;
    assign zero_half   = {{(ZERO_W - 1) {1'b0}}, 1'b1} << check_log2;
    assign zero_band   = (zero_half << 1) >> cfg_zero_band;

    // Measure the error power and the zero decisions of every pair over each window
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_measure
            reg  [ POWER_W-1:0] power_reg;
            reg  [  ZERO_W-1:0] zeros_reg;
            wire [   ERR_W-1:0] err;
            wire [   ERR_W-2:0] mag;
            wire [   MAG_W-1:0] mag_clamped;
            wire [    SQ_W-1:0] square;
            wire [   SYM_W-1:0] sym_even;
            wire [   SYM_W-1:0] sym_odd;
            wire [         1:0] zero_pair;
            wire [  ZERO_W-1:0] deviation;
            wire [  ZERO_W-1:0] deviation_abs;
            wire [MAG_DROP-1:0] unused_mag_bits;

            // Take one symbol per clock, the even and odd ones in turn, as a one's complement magnitude
            assign err = prescale_reg[0] ? eq_err[(2*p+1)*ERR_W+:ERR_W] : eq_err[(2*p)*ERR_W+:ERR_W];
            assign mag = err[ERR_W-2:0] ^ {(ERR_W - 1) {err[ERR_W-1]}};
            assign unused_mag_bits = mag[MAG_DROP-1:0];

            // Square the magnitude in sixteenths of the slicer unit, clamped at 31
            assign mag_clamped = (|mag[ERR_W-2:MAG_DROP+MAG_W]) ? {MAG_W{1'b1}} : mag[MAG_DROP+:MAG_W];
            assign square = mag_clamped * mag_clamped;

            assign sym_even  = dec_sym[(2*p)*SYM_W+:SYM_W];
            assign sym_odd   = dec_sym[(2*p+1)*SYM_W+:SYM_W];
            assign zero_pair = {1'b0, sym_even == {SYM_W{1'b0}}} + {1'b0, sym_odd == {SYM_W{1'b0}}};

            always @(posedge clk) begin
                power_reg <= (window_end_reg ? {POWER_W{1'b0}} : power_reg) + {{(POWER_W - SQ_W) {1'b0}}, square};
                zeros_reg <= (window_end_reg ? {ZERO_W{1'b0}} : zeros_reg) + {{(ZERO_W - 2) {1'b0}}, zero_pair};
            end

            // Compare the finished window
            assign deviation      = zeros_reg - zero_half;
            assign deviation_abs  = deviation[ZERO_W-1] ? -deviation : deviation;
            assign power_check[p] = power_reg < check_limit;

            // Accept any share below the band in 100BASE-TX, whose data can hold one level for long
            // runs. The rule is generated in build T alone, which keeps the sequencer proof at its size.
            if (BUILD_T != 0) begin : g_zeros_mlt3
                assign zeros_ok[p] = (zero_upper & deviation[ZERO_W-1]) | (deviation_abs <= zero_band);
            end else begin : g_zeros_1000t
                assign zeros_ok[p] = deviation_abs <= zero_band;
            end
        end
    endgenerate

    // Offset pairs find their codes by their own loops: every pair of a start of all pairs, else all
    // but the lead pair, whose detector drives the common loop
    assign others       = used_pairs & ~lead_pair;
    assign offset_pairs = all_pairs ? used_pairs : others;

    // Step the pairs at window ends, retry failed pairs, and order the lead pair and the others
    reg [NP*2-1:0] state_next;
    reg [NP*4-1:0] windows_next;
    reg [  NP-1:0] cleared_next;
    reg [  NP-1:0] start_next;
    reg [  NP-1:0] retry_next;
    reg [  NP-1:0] far_next;
    reg [     1:0] phase_next;
    reg [     3:0] retries_next;
    reg            failed_next;
    reg [  NP-1:0] begin_pairs;
    reg [  NP-1:0] fail;
    reg [  NP-1:0] stop;
    reg            lead_fail;
    reg [  NP-1:0] clear_begin;
    reg [     1:0] state_p;
    reg [     3:0] windows_p;
    reg [     3:0] dd_last;
    reg            step_now;
    integer        i;

    always @(*) begin
        state_next   = pair_state_reg;
        windows_next = pair_windows_reg;
        cleared_next = cleared_reg;
        start_next   = {NP{1'b0}};
        retry_next   = {NP{1'b0}};
        far_next     = far_reg;
        phase_next   = phase_reg;
        retries_next = retries_reg;
        failed_next  = failed_reg;
        begin_pairs  = {NP{1'b0}};
        fail         = {NP{1'b0}};
        stop         = {NP{1'b0}};
        lead_fail    = 1'b0;
        dd_last      = (cfg_dd_windows == 4'd0) ? 4'd0 : cfg_dd_windows - 4'd1;
        step_now     = window_end_reg && !freeze && !failed_reg;

        // Judge each pair at the end of a window
        for (i = 0; i < NP; i = i + 1) begin
            state_p   = pair_state_reg[i*2+:2];
            windows_p = pair_windows_reg[i*4+:4];
            if (step_now) begin
                case (state_p)
                    PS_CLEAR: begin
                        if (!code_walking[i]) begin
                            state_next[i*2+:2]   = PS_TRAIN;
                            windows_next[i*4+:4] = 4'd0;
                            start_next[i]        = 1'b1;
                        end
                    end
                    PS_TRAIN: begin
                        if (windows_p >= dd_last) begin
                            if (power_check[i] && zeros_ok[i]) begin
                                state_next[i*2+:2] = PS_PASS;
                            end else begin
                                fail[i] = 1'b1;
                            end
                        end else begin
                            windows_next[i*4+:4] = windows_p + 4'd1;
                        end
                    end
                    default: begin
                        state_next[i*2+:2] = state_p;
                    end
                endcase
            end
        end

        // Order the pairs
        case (phase_reg)
            PH_IDLE: begin
                if (step_now) begin
                    begin_pairs = all_pairs ? used_pairs : lead_pair;
                    phase_next  = all_pairs ? PH_OTHERS : PH_LEAD;
                end
            end
            PH_LEAD: begin
                if (step_now && (lead_pair & passed) != {NP{1'b0}}) begin
                    begin_pairs = others;
                    phase_next  = PH_OTHERS;
                end
            end
            default: begin
                phase_next = phase_reg;
            end
        endcase

        // Retry a failed pair from 32 codes on, or every pair when the lead pair of an ordered start fails
        lead_fail = !all_pairs && ((fail & lead_pair) != {NP{1'b0}});
        if (fail != {NP{1'b0}}) begin
            if (retries_reg == cfg_retries) begin
                failed_next = 1'b1;
                stop        = used_pairs;
            end else begin
                retries_next = retries_reg + 4'd1;
                if (lead_fail) begin
                    stop         = others;
                    retry_next   = lead_pair;
                    cleared_next = used_pairs;
                    phase_next   = PH_LEAD;
                end else begin
                    retry_next   = fail;
                    cleared_next = cleared_next | fail;
                end
            end
        end

        // Start each pair cleared, or straight into its check when it keeps its held state. The first start
        // takes its base preset from the level rule, and every retry takes the other one.
        for (i = 0; i < NP; i = i + 1) begin
            if (retry_next[i]) begin
                state_next[i*2+:2]   = PS_CLEAR;
                windows_next[i*4+:4] = 4'd0;
                far_next[i]          = !far_reg[i];
            end else if (begin_pairs[i] && used_pairs[i]) begin
                windows_next[i*4+:4] = 4'd0;
                far_next[i]          = level_far[i];
                if (held && !cleared_next[i]) begin
                    state_next[i*2+:2] = PS_TRAIN;
                    start_next[i]      = 1'b1;
                end else begin
                    state_next[i*2+:2] = PS_CLEAR;
                    cleared_next[i]    = 1'b1;
                end
            end else if (stop[i]) begin
                state_next[i*2+:2]   = PS_IDLE;
                windows_next[i*4+:4] = 4'd0;
            end
        end

        // Leave every pair idle outside the acquisition
        if (!run) begin
            state_next   = {(NP * 2) {1'b0}};
            windows_next = {(NP * 4) {1'b0}};
            cleared_next = {NP{1'b0}};
            start_next   = {NP{1'b0}};
            retry_next   = {NP{1'b0}};
            far_next     = far_reg;
            phase_next   = PH_IDLE;
            retries_next = 4'd0;
            failed_next  = 1'b0;
        end

        // Note the pairs whose clear begins
        for (i = 0; i < NP; i = i + 1) begin
            clear_begin[i] = state_next[i*2+:2] == PS_CLEAR && pair_state_reg[i*2+:2] != PS_CLEAR;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            pair_state_reg   <= {(NP * 2) {1'b0}};
            pair_windows_reg <= {(NP * 4) {1'b0}};
            cleared_reg      <= {NP{1'b0}};
            start_reg        <= {NP{1'b0}};
            retry_reg        <= {NP{1'b0}};
            far_reg          <= {NP{1'b0}};
            phase_reg        <= PH_IDLE;
            retries_reg      <= 4'd0;
            failed_reg       <= 1'b0;
        end else begin
            pair_state_reg   <= state_next;
            pair_windows_reg <= windows_next;
            cleared_reg      <= cleared_next;
            start_reg        <= start_next;
            retry_reg        <= retry_next;
            far_reg          <= far_next;
            phase_reg        <= phase_next;
            retries_reg      <= retries_next;
            failed_reg       <= failed_next;
        end
    end

    // Count the first clocks of the clears that began together. Every clear begins at a window end, so
    // one count serves all pairs.
    always @(posedge clk) begin
        if (!rst_n) begin
            fresh_reg     <= {NP{1'b0}};
            clear_age_reg <= 2'd3;
        end else if (clear_begin != {NP{1'b0}}) begin
            fresh_reg     <= clear_begin;
            clear_age_reg <= 2'd0;
        end else if (clear_age_reg != 2'd3) begin
            clear_age_reg <= clear_age_reg + 2'd1;
        end
    end

    // Gate the registered pair states with run, so that every control ends in the clock that run falls
    wire [NP-1:0] clearing;
    wire [NP-1:0] training;
    wire [NP-1:0] clear_held;
    wire [NP-1:0] train_held;
    wire [NP-1:0] pass_held;

    generate
        for (p = 0; p < NP; p = p + 1) begin : g_control
            wire [1:0] pair_state;

            assign pair_state    = pair_state_reg[p*2+:2];
            assign clear_held[p] = pair_state == PS_CLEAR;
            assign train_held[p] = pair_state == PS_TRAIN;
            assign pass_held[p]  = pair_state == PS_PASS;
            assign clearing[p]   = run && clear_held[p];
            assign training[p]   = run && train_held[p];
            assign passed[p]     = run && pass_held[p];
        end
    endgenerate

    // A held pair that fails is cleared together with its cancellers, because they were trained at the
    // code that the retry leaves
    assign pair_adapt  = freeze ? {NP{1'b0}} : (training | passed);
    assign pair_clear  = clearing;
    assign canc_clear  = held ? clearing : {NP{1'b0}};
    assign cursor_hold = clearing | training;
    assign pair_start  = run ? start_reg : {NP{1'b0}};
    assign pair_retry  = run ? retry_reg : {NP{1'b0}};
    assign offset_run  = freeze ? {NP{1'b0}} : (training & cleared_reg & offset_pairs);
    // Close the common loop on the lead pair from the clock after its start, because the detector of the
    // start clock was formed before alp_timing took the pair's anchor reference
    assign common_mask = all_pairs ? passed : (passed | (lead_pair & training & ~start_reg));
    assign lead_live   = !all_pairs && ((common_mask & lead_pair) != {NP{1'b0}});

    // Give the loop controls without the run gate as well. The sequencer selects them with its own run,
    // which keeps the gate off the path through the timing loop.
    assign offset_run_ungated  = freeze ? {NP{1'b0}} : (train_held & cleared_reg & offset_pairs);
    assign common_mask_ungated = all_pairs ? pass_held : (pass_held | (lead_pair & train_held & ~start_reg));
    assign active      = clearing | training;
    assign done        = run && ((passed | ~used_pairs) == {NP{1'b1}});
    assign failed      = failed_reg;
    assign preset_far  = far_reg;
    assign retries     = retries_reg;

    // Report clears in their first three clocks from the registered states, so that the sequencer can
    // keep run until every bank group has been written once
    assign clear_fresh = (clear_age_reg == 2'd3) ? {NP{1'b0}} : (fresh_reg & clear_held);

endmodule
