// Sequencer timers and gears

`include "alp_defines.vh"
`include "alp_seq_states.vh"

module alp_seq_timer (
    input  wire                                   clk,
    input  wire                                   rst_n,
    input  wire                                   master_path,
    input  wire                                   cfg_mode_100tx,
    input  wire [2:0]                             cfg_short_shift,
    input  wire [`ALP_TIMER_W-1:0]                cfg_t_quiet,
    input  wire [`ALP_TIMER_W-1:0]                cfg_t_w1,
    input  wire [`ALP_TIMER_W-1:0]                cfg_t_w2,
    input  wire [`ALP_TIMER_W-1:0]                cfg_t_w2sub,
    input  wire [`ALP_TIMER_W-1:0]                cfg_t_w3,
    input  wire [`ALP_TIMER_W-1:0]                cfg_t_w4,
    input  wire [`ALP_TIMER_W-1:0]                cfg_t_ready,
    input  wire [`ALP_TIMER_W-1:0]                cfg_t_acq,
    input  wire [`ALP_TIMER_W-1:0]                cfg_t_w2wait,
    input  wire [(`ALP_GEARS-1)*`ALP_TIMER_W-1:0] cfg_gear_timer,
    input  wire [4:0]                             state,
    input  wire [4:0]                             state_next,
    input  wire [2:0]                             step,
    input  wire                                   window_enter,
    input  wire                                   step_enter,
    input  wire                                   short_mode,
    input  wire                                   gears_run,
    input  wire                                   cfg_link_en,
    input  wire                                   clear_keep,
    input  wire [`ALP_FILTERS-1:0]                clear_need,
    input  wire [`ALP_FILTERS-1:0]                handed_banks,
    output wire                                   frame_tick,
    output wire                                   win_expired,
    output wire                                   win_started,
    output wire                                   acq_over,
    output wire                                   step_expired,
    output wire                                   w3_wait_over,
    output wire                                   clear_done,
    output wire [3:0]                             clear_count,
    output wire [`ALP_FILTERS-1:0]                clear_banks,
    output wire                                   canc_clear_soon,
    output wire [`ALP_GEAR_W-1:0]                 gear_count
);

    localparam integer TW = `ALP_TIMER_W;
    localparam integer UNIT_LOG2 = `ALP_TIMER_UNIT_LOG2;
    localparam integer FRAME_W = 7;
    localparam integer WIN_W = TW + 2;
    localparam integer GW = `ALP_GEAR_W;
    localparam integer NF = `ALP_FILTERS;
    localparam [TW-1:0] GUARD = `ALP_SEQ_GUARD;
    localparam [TW-1:0] SETTLE_MIN = `ALP_SEQ_SETTLE_MIN;
    localparam [3:0] CLEAR_DONE = `ALP_SEQ_CLEAR_DONE;
    localparam [3:0] CLEAR_LAST = CLEAR_DONE - 4'd1;
    localparam [TW-1:0] DIAG_FILL = `ALP_SEQ_DIAG_FILL;
    localparam [GW-1:0] GEAR_TRACK = 2'd3;
    localparam [GW-1:0] GEAR_W4 = `ALP_SEQ_W4_GEAR;
    localparam [GW-1:0] GEAR_W3 = `ALP_SEQ_W3_GEAR;

    // States and steps decoded here
    localparam [4:0] ST_QUIET = `ALP_SEQ_QUIET;
    localparam [4:0] ST_LISTEN = `ALP_SEQ_LISTEN;
    localparam [4:0] ST_W1 = `ALP_SEQ_W1;
    localparam [4:0] ST_W2 = `ALP_SEQ_W2;
    localparam [4:0] ST_W3 = `ALP_SEQ_W3;
    localparam [4:0] ST_W4 = `ALP_SEQ_W4;
    localparam [4:0] ST_READY = `ALP_SEQ_READY;
    localparam [4:0] ST_LINK = `ALP_SEQ_LINK;
    localparam [4:0] ST_DIAG = `ALP_SEQ_DIAG;
    localparam [2:0] STEP_WAIT = `ALP_SEQ_STEP_WAIT;
    localparam [2:0] STEP_GAP = `ALP_SEQ_STEP_GAP;
    localparam [2:0] STEP_MEAS = `ALP_SEQ_STEP_MEAS;
    localparam [2:0] STEP_SETTLE = `ALP_SEQ_STEP_SETTLE;
    localparam [2:0] STEP_SNAP = `ALP_SEQ_STEP_SNAP;

    reg [FRAME_W-1:0] prescale_reg;
    reg [WIN_W-1:0]   win_count_reg;
    reg [TW-1:0]      step_count_reg;
    reg [GW-1:0]      gear_reg;
    reg [3:0]         clear_count_reg;
    reg [NF-1:0]      clear_banks_reg;
    reg               clear_further_reg;
    reg               canc_clear_reg;

    // Prescaler ticks
    wire unit_tick;

    assign unit_tick  = (prescale_reg[UNIT_LOG2-1:0] == {UNIT_LOG2{1'b1}});
    assign frame_tick = (prescale_reg == {FRAME_W{1'b1}});

    // Shortened timers after the acknowledgement
    wire [2:0]    shift;
    wire [TW-1:0] t_w3_used;
    wire [TW-1:0] t_w4_used;
    wire [TW-1:0] gear_time;
    reg  [TW-1:0] gear_timer;

    assign shift     = short_mode ? cfg_short_shift : 3'd0;
    assign t_w3_used = cfg_t_w3 >> shift;
    assign t_w4_used = cfg_t_w4 >> shift;

    // Gear 3 is tracking and never ends
    always @(*) begin
        case (gear_reg)
            2'd0:    gear_timer = cfg_gear_timer[0+:TW];
            2'd1:    gear_timer = cfg_gear_timer[TW+:TW];
            2'd2:    gear_timer = cfg_gear_timer[2*TW+:TW];
            default: gear_timer = {TW{1'b1}};
        endcase
    end

    assign gear_time = gear_timer >> shift;

    // Window length or timeout
    reg [WIN_W-1:0] win_limit;

    always @(*) begin
        case (state)
            ST_QUIET:  win_limit = {2'b00, cfg_t_quiet};
            ST_LISTEN: win_limit = {2'b00, cfg_t_w1};
            ST_W1:
            win_limit = master_path || cfg_mode_100tx ? {2'b00, cfg_t_w1} :
                                                        {2'b00, cfg_t_w1} + {2'b00, GUARD};
            ST_W2: begin
                if (master_path) begin
                    win_limit = {2'b00, cfg_t_w2sub} + {2'b00, cfg_t_w2} + {2'b00, GUARD} * 3;
                end else begin
                    win_limit = {2'b00, cfg_t_w2sub} + {2'b00, cfg_t_w2} + {2'b00, GUARD};
                end
            end
            ST_W3:
            win_limit = master_path ? {2'b00, t_w3_used} : {2'b00, t_w3_used} + {2'b00, GUARD};
            ST_W4:     win_limit = {2'b00, t_w4_used};
            ST_DIAG:   win_limit = {2'b00, cfg_t_w3};
            default:   win_limit = {2'b00, cfg_t_ready};
        endcase
    end

    // Step length or least wait, the far-end measurement in parts
    reg  [TW-1:0] step_limit;
    wire [TW-1:0] far_time;

    assign far_time = cfg_t_w2sub >> `ALP_SEQ_FAR_STEPS_LOG2;

    always @(*) begin
        case (step)
            STEP_WAIT:   step_limit = (state == ST_DIAG) ? DIAG_FILL : cfg_t_w2wait;
            STEP_GAP:    step_limit = GUARD;
            STEP_MEAS:   step_limit = (state == ST_W2 && !master_path) ? cfg_t_w2sub : far_time;
            STEP_SETTLE: step_limit = SETTLE_MIN;
            STEP_SNAP:   step_limit = cfg_t_ready;
            default:     step_limit = gear_time;
        endcase
    end

    // First gear of the window or step that starts
    reg [GW-1:0] gear_start;

    always @(*) begin
        if (state_next == ST_READY || state_next == ST_LINK) begin
            gear_start = GEAR_TRACK;
        end else if (state_next == ST_W4) begin
            gear_start = GEAR_W4;
        end else if (state_next == ST_W3 && !master_path && !cfg_mode_100tx) begin
            gear_start = GEAR_W3;
        end else begin
            gear_start = {GW{1'b0}};
        end
    end

    assign win_expired  = (win_count_reg >= win_limit);
    assign win_started  = (win_count_reg != {WIN_W{1'b0}});
    assign acq_over     = (win_count_reg >= {2'b00, cfg_t_acq});
    assign step_expired = (step_count_reg >= step_limit);
    assign w3_wait_over = (win_count_reg >= {2'b00, GUARD} * 2);

    // Bank clears of the quiet state and the diagnostic
    wire clear_first;
    wire clear_ended;
    wire clear_more;
    wire clear_enter;

    assign clear_first = (clear_count_reg == 4'd0) && (state == ST_QUIET || state == ST_DIAG);
    assign clear_ended = (clear_count_reg >= CLEAR_DONE);
    // Fix the banks of a clear in its first clock, so that no input changes them before the report
    assign clear_banks = clear_first ? (clear_banks_reg | clear_need) : clear_banks_reg;
    // Clear every bank once more, before the attempt may leave the quiet state, when it needs a bank that its
    // clear left out
    assign clear_more  = (state == ST_QUIET) && clear_ended && cfg_link_en && !clear_further_reg &&
                         ((clear_need & ~clear_banks_reg) != {NF{1'b0}});
    assign clear_done  = clear_ended && !clear_more;
    assign clear_enter = (window_enter && state_next == ST_QUIET && !clear_keep) ||
                         (state_next == ST_DIAG && (state != ST_DIAG || (step == STEP_SNAP && window_enter)));

    // Open the canceller banks from the clock before any clear that may write them. canc_off reaches every
    // canceller lane, so it is formed from this register rather than from the decoded clear.
    wire canc_clear_next;

    assign canc_clear_next = clear_enter || clear_more ||
                             ((state == ST_QUIET || (state == ST_DIAG && step == STEP_WAIT)) &&
                              (clear_count_reg < CLEAR_LAST) &&
                              (clear_banks[`ALP_FILT_FFE-1:0] != {`ALP_FILT_FFE{1'b0}}));
    assign canc_clear_soon = canc_clear_reg;

    // Count windows, steps and gears in units
    always @(posedge clk) begin
        if (!rst_n) begin
            prescale_reg    <= {FRAME_W{1'b0}};
            win_count_reg   <= {WIN_W{1'b0}};
            step_count_reg  <= {TW{1'b0}};
            gear_reg        <= {GW{1'b0}};
            clear_count_reg <= 4'd0;
            clear_banks_reg   <= {NF{1'b0}};
            clear_further_reg <= 1'b0;
            canc_clear_reg    <= 1'b0;
        end else begin
            prescale_reg <= prescale_reg + 1'b1;

            // Restart the window count at every entry
            if (window_enter) begin
                win_count_reg <= {WIN_W{1'b0}};
            end else if (unit_tick && win_count_reg != {WIN_W{1'b1}}) begin
                win_count_reg <= win_count_reg + 1'b1;
            end

            // Restart the step count and the gear at every step, and step the gears
            if (window_enter || step_enter) begin
                step_count_reg <= {TW{1'b0}};
                gear_reg       <= gear_start;
            end else if (gears_run && step_expired && gear_reg != GEAR_TRACK) begin
                step_count_reg <= {TW{1'b0}};
                gear_reg       <= gear_reg + 1'b1;
            end else if (unit_tick && step_count_reg != {TW{1'b1}}) begin
                step_count_reg <= step_count_reg + 1'b1;
            end

            // Clear the banks at the quiet and diagnostic entries, at a restart in the quiet state that does
            // not keep the running clear, and again when the attempt needs more banks. The count stops one
            // past the clock of the report, so that the report lasts one clock and clear_done stays high after
            // it.
            if (clear_enter || clear_more) begin
                clear_count_reg <= 4'd0;
            end else if (clear_count_reg <= CLEAR_DONE) begin
                clear_count_reg <= clear_count_reg + 1'b1;
            end

            // Carry the banks of a clear that an entry cuts into the next one
            if (clear_enter) begin
                clear_banks_reg   <= clear_ended ? handed_banks : clear_banks;
                clear_further_reg <= 1'b0;
            end else if (clear_more) begin
                clear_banks_reg   <= {NF{1'b1}};
                clear_further_reg <= 1'b1;
            end else if (clear_first) begin
                clear_banks_reg <= clear_banks;
            end
            canc_clear_reg <= canc_clear_next;
        end
    end

    assign clear_count = clear_count_reg;
    assign gear_count  = gear_reg;

endmodule
