// Equalizer acquisition steps and check

`include "alp_defines.vh"

module alp_seq_acq (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [                          3:0] cfg_check_log2,
    input  wire [                          3:0] cfg_zero_band,
    input  wire [                          3:0] cfg_retries,
    input  wire [                          3:0] cfg_blind_windows,
    input  wire [                          3:0] cfg_dd_windows,
    input  wire [                          3:0] cfg_lock_windows,
    input  wire [       `ALP_ACQ_THRESH_W-1:0] cfg_switch_thresh,
    input  wire [       `ALP_ACQ_THRESH_W-1:0] cfg_check_thresh,
    input  wire [               `ALP_PAIRS-1:0] used_pairs,
    input  wire [               `ALP_PAIRS-1:0] lead_pair,
    input  wire                                 run,
    input  wire                                 all_pairs,
    input  wire                                 freeze,
    input  wire                                 search_done,
    input  wire [  `ALP_PAIRS*2*`ALP_SYM_W-1:0] dec_sym,
    input  wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0] eq_err,
    output wire [               `ALP_PAIRS-1:0] pair_adapt,
    output wire [               `ALP_PAIRS-1:0] pair_blind,
    output wire [               `ALP_PAIRS-1:0] pair_clear,
    output wire [               `ALP_PAIRS-1:0] det_mask,
    output wire                                 loop_hold,
    output wire [               `ALP_PAIRS-1:0] passed,
    output wire                                 search_start,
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
    localparam [2:0] PS_IDLE = 3'd0;
    localparam [2:0] PS_CLEAR = 3'd1;
    localparam [2:0] PS_BLIND = 3'd2;
    localparam [2:0] PS_DD = 3'd3;
    localparam [2:0] PS_PASS = 3'd4;
    localparam [2:0] PS_LOCK = 3'd5;

    // Phases of the slave's order
    localparam [1:0] PH_IDLE = 2'd0;
    localparam [1:0] PH_LEAD = 2'd1;
    localparam [1:0] PH_SEARCH = 2'd2;
    localparam [1:0] PH_OTHERS = 2'd3;

    reg  [     WIN_LOG2_MAX-1:0] prescale_reg;
    reg                          window_end_reg;
    reg  [             NP*3-1:0] pair_state_reg;
    reg  [             NP*4-1:0] pair_windows_reg;
    reg  [                  1:0] phase_reg;
    reg                          search_start_reg;
    reg                          search_wait_reg;
    reg  [                  3:0] retries_reg;
    reg                          failed_reg;

    wire [     WIN_LOG2_MAX-1:0] window_mask;
    wire                         window_tick;
    wire [          POWER_W-1:0] switch_limit;
    wire [          POWER_W-1:0] check_limit;
    wire [           ZERO_W-1:0] zero_half;
    wire [           ZERO_W-1:0] zero_band;
    wire [                  3:0] check_log2;
    wire [               NP-1:0] power_switch;
    wire [               NP-1:0] power_check;
    wire [               NP-1:0] zeros_ok;
    wire [               NP-1:0] others;
    wire [               NP-1:0] lead_dd;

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
    assign switch_limit = {{(POWER_W - TH_W) {1'b0}}, cfg_switch_thresh} << check_log2;
    assign check_limit  = {{(POWER_W - TH_W) {1'b0}}, cfg_check_thresh} << check_log2;
    assign zero_half    = {{(ZERO_W - 1) {1'b0}}, 1'b1} << check_log2;
    assign zero_band    = (zero_half << 1) >> cfg_zero_band;

    // Measure the error power and the zero decisions of every pair over each window
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_measure
            reg  [POWER_W-1:0] power_reg;
            reg  [ ZERO_W-1:0] zeros_reg;
            wire [  ERR_W-1:0] err;
            wire [  ERR_W-2:0] mag;
            wire [  MAG_W-1:0] mag_clamped;
            wire [   SQ_W-1:0] square;
            wire [  SYM_W-1:0] sym_even;
            wire [  SYM_W-1:0] sym_odd;
            wire [        1:0] zero_pair;
            wire [ ZERO_W-1:0] deviation;
            wire [ ZERO_W-1:0] deviation_abs;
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
            assign deviation     = zeros_reg - zero_half;
            assign deviation_abs = deviation[ZERO_W-1] ? -deviation : deviation;
            assign power_switch[p] = power_reg < switch_limit;
            assign power_check[p]  = power_reg < check_limit;
            assign zeros_ok[p]     = deviation_abs <= zero_band;
        end
    endgenerate

    assign others = used_pairs & ~lead_pair;

    // Let the loop lock on the lead pair's preset before it adapts, in an ordered start only
    wire [NP-1:0] lock_first;

    assign lock_first = (all_pairs || cfg_lock_windows == 4'd0) ? {NP{1'b0}} : lead_pair;

    // Step the pairs at window ends, restart failed pairs, and order the lead pair, search and others
    reg [   NP*3-1:0] state_next;
    reg [   NP*4-1:0] windows_next;
    reg [        1:0] phase_next;
    reg               search_start_next;
    reg [        3:0] retries_next;
    reg               failed_next;
    reg [     NP-1:0] start;
    reg [     NP-1:0] fail;
    reg [     NP-1:0] stop;
    reg               lead_fail;
    reg [        2:0] state_p;
    reg [        3:0] windows_p;
    reg [        3:0] dd_last;
    integer           i;

    always @(*) begin
        state_next        = pair_state_reg;
        windows_next      = pair_windows_reg;
        phase_next        = phase_reg;
        search_start_next = 1'b0;
        retries_next      = retries_reg;
        failed_next       = failed_reg;
        start             = {NP{1'b0}};
        fail              = {NP{1'b0}};
        stop              = {NP{1'b0}};
        lead_fail         = 1'b0;
        dd_last           = (cfg_dd_windows == 4'd0) ? 4'd0 : cfg_dd_windows - 4'd1;

        // Judge each pair at the end of a window
        for (i = 0; i < NP; i = i + 1) begin
            state_p   = pair_state_reg[i*3+:3];
            windows_p = pair_windows_reg[i*4+:4];
            if (window_end_reg && !freeze && !failed_reg) begin
                case (state_p)
                    PS_CLEAR: begin
                        state_next[i*3+:3]   = lock_first[i] ? PS_LOCK : PS_BLIND;
                        windows_next[i*4+:4] = 4'd0;
                    end
                    PS_LOCK: begin
                        if (windows_p + 4'd1 >= cfg_lock_windows) begin
                            state_next[i*3+:3]   = PS_BLIND;
                            windows_next[i*4+:4] = 4'd0;
                        end else begin
                            windows_next[i*4+:4] = windows_p + 4'd1;
                        end
                    end
                    PS_BLIND: begin
                        if (power_switch[i]) begin
                            state_next[i*3+:3]   = PS_DD;
                            windows_next[i*4+:4] = 4'd0;
                        end else if (windows_p + 4'd1 >= cfg_blind_windows) begin
                            fail[i] = 1'b1;
                        end else begin
                            windows_next[i*4+:4] = windows_p + 4'd1;
                        end
                    end
                    PS_DD: begin
                        if (windows_p >= dd_last) begin
                            if (power_check[i] && zeros_ok[i]) begin
                                state_next[i*3+:3] = PS_PASS;
                            end else begin
                                fail[i] = 1'b1;
                            end
                        end else begin
                            windows_next[i*4+:4] = windows_p + 4'd1;
                        end
                    end
                    default: begin
                        state_next[i*3+:3] = state_p;
                    end
                endcase
            end
        end

        // Order the pairs
        case (phase_reg)
            PH_IDLE: begin
                if (run && !freeze && !failed_reg) begin
                    if (all_pairs) begin
                        start      = used_pairs;
                        phase_next = PH_OTHERS;
                    end else begin
                        start      = lead_pair;
                        phase_next = PH_LEAD;
                    end
                end
            end
            PH_LEAD: begin
                if (|(lead_pair & passed)) begin
                    if (others == {NP{1'b0}}) begin
                        phase_next = PH_OTHERS;
                    end else begin
                        search_start_next = 1'b1;
                        phase_next        = PH_SEARCH;
                    end
                end
            end
            PH_SEARCH: begin
                if (!search_wait_reg && !search_start_reg && search_done) begin
                    start      = others;
                    phase_next = PH_OTHERS;
                end
            end
            default: begin
                phase_next = phase_reg;
            end
        endcase

        // Retry a failed pair, or every pair when the lead pair of an ordered start fails
        lead_fail = !all_pairs && (|(fail & lead_pair));
        if (|fail) begin
            if (retries_reg == cfg_retries) begin
                failed_next = 1'b1;
                stop        = used_pairs;
            end else begin
                retries_next = retries_reg + 4'd1;
                if (lead_fail) begin
                    stop              = used_pairs;
                    start             = lead_pair;
                    phase_next        = PH_LEAD;
                    search_start_next = 1'b0;
                end else begin
                    start = start | fail;
                end
            end
        end

        for (i = 0; i < NP; i = i + 1) begin
            if (start[i] && used_pairs[i]) begin
                state_next[i*3+:3]   = PS_CLEAR;
                windows_next[i*4+:4] = 4'd0;
            end else if (stop[i]) begin
                state_next[i*3+:3]   = PS_IDLE;
                windows_next[i*4+:4] = 4'd0;
            end
        end

        // Leave every pair idle outside the acquisition
        if (!run) begin
            state_next   = {(NP * 3) {1'b0}};
            windows_next = {(NP * 4) {1'b0}};
            phase_next   = PH_IDLE;
            retries_next = 4'd0;
            failed_next  = 1'b0;
            search_start_next = 1'b0;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            pair_state_reg   <= {(NP * 3) {1'b0}};
            pair_windows_reg <= {(NP * 4) {1'b0}};
            phase_reg        <= PH_IDLE;
            search_start_reg <= 1'b0;
            search_wait_reg  <= 1'b0;
            retries_reg      <= 4'd0;
            failed_reg       <= 1'b0;
        end else begin
            pair_state_reg   <= state_next;
            pair_windows_reg <= windows_next;
            phase_reg        <= phase_next;
            search_start_reg <= search_start_next;
            search_wait_reg  <= search_start_reg;
            retries_reg      <= retries_next;
            failed_reg       <= failed_next;
        end
    end

    // Pair controls
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_control
            wire [2:0] pair_state;

            assign pair_state    = pair_state_reg[p*3+:3];
            assign passed[p]     = pair_state == PS_PASS;
            assign pair_blind[p] = pair_state == PS_BLIND;
            assign pair_clear[p] = pair_state == PS_CLEAR;
            assign lead_dd[p]    = pair_state == PS_DD;
            assign pair_adapt[p] = !freeze && (pair_state == PS_BLIND || pair_state == PS_DD || pair_state == PS_PASS);
        end
    endgenerate

    // Close the loop on the lead pair from the start and on the others once they pass. Hold it while the
    // lead pair trains after its lock, so that the phase does not move under the adapting FFE.
    wire [NP-1:0] lead_training;

    assign lead_training = lead_pair & (pair_blind | lead_dd);
    assign loop_hold     = (lock_first != {NP{1'b0}}) && (lead_training != {NP{1'b0}});
    assign det_mask      = lead_pair | (passed & others);
    assign search_start = search_start_reg;
    assign done         = run && ((passed | ~used_pairs) == {NP{1'b1}});
    assign failed       = failed_reg;
    assign retries      = retries_reg;

endmodule
