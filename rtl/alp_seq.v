// Startup sequencer

`include "alp_defines.vh"
`include "alp_seq_states.vh"

module alp_seq (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          cfg_link_en,
    input  wire                                          cfg_role_master,
    input  wire                                          cfg_retrain_held,
    input  wire                                          cfg_use_loaded,
    input  wire                                          cfg_held_valid,
    input  wire                                          cfg_restart,
    input  wire                                          cfg_mode_100tx,
    input  wire [1:0]                                    cfg_rx_pair,
    input  wire [3:0]                                    cfg_flag_filter,
    input  wire [3:0]                                    cfg_ready_k,
    input  wire [3:0]                                    cfg_mse_windows,
    input  wire [3:0]                                    cfg_marker_quiet,
    input  wire [2:0]                                    cfg_short_shift,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_quiet,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w1,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w2,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w2sub,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w3,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w4,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_ready,
    input  wire [`ALP_GEARS*32-1:0]                      cfg_gear,
    input  wire [(`ALP_GEARS-1)*`ALP_TIMER_W-1:0]        cfg_gear_timer,
    input  wire                                          cfg_gear_manual,
    input  wire [`ALP_GEAR_W-1:0]                        cfg_gear_force,
    input  wire                                          cfg_force_en,
    input  wire [2:0]                                    cfg_force_window,
    input  wire [`ALP_MSE_W-1:0]                         cfg_mse_thresh,
    input  wire                                          cfg_diag_start,
    input  wire [1:0]                                    cfg_diag_pair,
    input  wire [`ALP_PAIRS-1:0]                         energy_det,
    input  wire [`ALP_PAIRS*`ALP_MSE_W-1:0]              mse,
    input  wire                                          mse_valid,
    input  wire [`ALP_PAIRS-1:0]                         agc_settled,
    input  wire                                          tim_search_done,
    input  wire                                          dsk_done,
    input  wire                                          dsk_fail_skew,
    input  wire                                          dsk_fail_timeout,
    input  wire                                          marker_seen,
    input  wire                                          far_flags_valid,
    input  wire                                          far_ready,
    input  wire                                          far_short,
    input  wire [`ALP_FILTERS-1:0]                       bank_valid,
    input  wire                                          diag_done,
    output wire [1:0]                                    tx_mode,
    output wire                                          tx_ready_flag,
    output wire                                          tx_short_flag,
    output wire [`ALP_PAIRS-1:0]                         tx_silence,
    output wire [`ALP_PAIRS-1:0]                         ec_adapt,
    output wire [`ALP_PAIRS-1:0]                         next_adapt,
    output wire [`ALP_PAIRS-1:0]                         ffe_adapt,
    output wire [`ALP_PAIRS-1:0]                         dfe_adapt,
    output wire                                          canc_off,
    output wire [`ALP_FILTERS-1:0]                       coef_clear,
    output wire [`ALP_FILTERS-1:0]                       bank_cleared,
    output wire [`ALP_MU_W-1:0]                          ec_mu,
    output wire [`ALP_MU_W-1:0]                          next_mu,
    output wire [`ALP_MU_W-1:0]                          ffe_mu,
    output wire [`ALP_MU_W-1:0]                          dfe_mu,
    output wire [`ALP_MU_W-1:0]                          agc_mu,
    output wire [`ALP_MU_W-1:0]                          blw_mu,
    output wire [`ALP_MU_W-1:0]                          tim_kp,
    output wire [`ALP_MU_W-1:0]                          tim_ki,
    output wire                                          agc_clear,
    output wire                                          agc_meas_echo,
    output wire                                          agc_meas_far,
    output wire                                          agc_set,
    output wire                                          fine_run,
    output wire                                          blw_run,
    output wire                                          held_load,
    output wire                                          tim_search_start,
    output wire                                          tim_loop_run,
    output wire                                          tim_loop_hold,
    output wire                                          dsk_start,
    output wire                                          rx_enable,
    output wire                                          diag_snap_req,
    output wire                                          diag_busy,
    output wire                                          seq_idle,
    output wire [4:0]                                    state,
    output wire [`ALP_GEAR_W-1:0]                        gear,
    output wire [`ALP_RSN_W-1:0]                         reason,
    output wire                                          link_up,
    output wire                                          ev_link_up,
    output wire                                          ev_link_down,
    output wire                                          ev_restart
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer TW = `ALP_TIMER_W;
    localparam integer UNIT_LOG2 = `ALP_TIMER_UNIT_LOG2;
    localparam integer FRAME_W = 7;
    localparam integer WIN_W = TW + 2;
    localparam integer GW = `ALP_GEAR_W;
    localparam integer MSE_W = `ALP_MSE_W;
    localparam integer RSN_W = `ALP_RSN_W;

    // Sequencer states
    localparam [4:0] ST_IDLE = `ALP_SEQ_IDLE;
    localparam [4:0] ST_QUIET = `ALP_SEQ_QUIET;
    localparam [4:0] ST_LISTEN = `ALP_SEQ_LISTEN;
    localparam [4:0] ST_W1 = `ALP_SEQ_W1;
    localparam [4:0] ST_W2 = `ALP_SEQ_W2;
    localparam [4:0] ST_W3 = `ALP_SEQ_W3;
    localparam [4:0] ST_W4 = `ALP_SEQ_W4;
    localparam [4:0] ST_READY = `ALP_SEQ_READY;
    localparam [4:0] ST_LINK = `ALP_SEQ_LINK;
    localparam [4:0] ST_DIAG = `ALP_SEQ_DIAG;

    // Steps inside a window
    localparam [2:0] STEP_WAIT = `ALP_SEQ_STEP_WAIT;
    localparam [2:0] STEP_GAP = `ALP_SEQ_STEP_GAP;
    localparam [2:0] STEP_MEAS = `ALP_SEQ_STEP_MEAS;
    localparam [2:0] STEP_SETTLE = `ALP_SEQ_STEP_SETTLE;
    localparam [2:0] STEP_SEARCH = `ALP_SEQ_STEP_SEARCH;
    localparam [2:0] STEP_RUN = `ALP_SEQ_STEP_RUN;
    localparam [2:0] STEP_SNAP = `ALP_SEQ_STEP_SNAP;

    // Guard of two energy windows plus margin, in timer units
    localparam [TW-1:0] GUARD = 16'd64;
    localparam [TW-1:0] SETTLE_MIN = 16'd2;
    localparam [3:0] CLEAR_DONE = 4'd9;
    localparam [GW-1:0] GEAR_TRACK = 2'd3;

    // Control registers
    reg  [4:0]          state_reg;
    reg  [4:0]          state_next;
    reg  [2:0]          step_reg;
    reg  [2:0]          step_next;
    reg  [FRAME_W-1:0]  prescale_reg;
    reg  [WIN_W-1:0]    win_count_reg;
    reg  [TW-1:0]       step_count_reg;
    reg  [GW-1:0]       gear_reg;
    reg  [3:0]          clear_count_reg;
    reg  [RSN_W-1:0]    reason_reg;
    reg                 restart_d_reg;
    reg                 diag_start_d_reg;
    reg                 force_d_reg;
    reg                 forced_reg;
    reg                 held_attempt_reg;
    reg                 held_ok_reg;
    reg                 loaded_stale_reg;
    reg                 short_mode_reg;
    reg                 short_seen_reg;
    reg  [3:0]          flag_count_reg;
    reg                 frame_seen_reg;
    reg                 search_seen_reg;
    reg                 energy_low_reg;
    reg                 energy_high_reg;
    reg                 dsk_seen_reg;
    reg                 mse_ok_reg;
    reg                 own_ready_reg;
    reg  [4:0]          ready_count_reg;
    reg  [3:0]          quiet_count_reg;
    reg                 armed_reg;
    reg  [3:0]          mse_bad_reg;

    // Registered pulses
    reg                 agc_clear_reg;
    reg                 held_load_reg;
    reg                 agc_set_reg;
    reg                 search_start_reg;
    reg                 dsk_start_reg;
    reg                 diag_snap_reg;
    reg                 ev_link_up_reg;
    reg                 ev_link_down_reg;
    reg                 ev_restart_reg;

    // Decisions of this clock
    reg                 window_enter;
    reg                 step_enter;
    reg                 restart;
    reg  [RSN_W-1:0]    restart_reason;
    reg                 agc_set_next;
    reg                 search_start_next;
    reg                 dsk_start_next;
    reg                 diag_snap_next;

    // Prescaler ticks
    wire unit_tick;
    wire frame_tick;

    assign unit_tick  = (prescale_reg[UNIT_LOG2-1:0] == {UNIT_LOG2{1'b1}});
    assign frame_tick = (prescale_reg == {FRAME_W{1'b1}});

    // Role and pairs in use
    wire             master_path;
    wire [NP-1:0]    rx_onehot;
    wire [NP-1:0]    used_pairs;
    wire             energy_all;
    wire             energy_none;
    wire             settled_all;

    assign master_path = cfg_role_master && !cfg_mode_100tx;
    assign rx_onehot   = 4'b0001 << cfg_rx_pair;
    assign used_pairs  = cfg_mode_100tx ? rx_onehot : {NP{1'b1}};
    assign energy_all  = &(energy_det | ~used_pairs);
    assign energy_none = ~|(energy_det & used_pairs);
    assign settled_all = &(agc_settled | ~used_pairs);

    // MSE against the threshold
    wire [NP-1:0] mse_over;

    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_mse
            assign mse_over[p] = used_pairs[p] && (mse[p*MSE_W +: MSE_W] > cfg_mse_thresh);
        end
    endgenerate

    // Edges of the command inputs
    wire restart_edge;
    wire diag_start_edge;
    wire force_edge;

    assign restart_edge    = cfg_restart && !restart_d_reg;
    assign diag_start_edge = cfg_diag_start && !diag_start_d_reg;
    assign force_edge      = cfg_force_en != force_d_reg;

    // Attempt type at the quiet entry
    wire use_loaded;
    wire held_wanted;
    wire held_failed;
    wire attempt_held;
    wire attempt_loaded;

    assign use_loaded     = cfg_use_loaded && cfg_held_valid && !loaded_stale_reg;
    assign held_wanted    = use_loaded || (cfg_retrain_held && held_ok_reg);
    assign attempt_held   = held_wanted && !held_failed;
    assign attempt_loaded = use_loaded && !held_failed;

    // Shortened timers after the acknowledgement
    wire [2:0]    shift;
    wire [TW-1:0] t_w3_used;
    wire [TW-1:0] t_w4_used;
    wire [TW-1:0] gear_time;

    assign shift     = short_mode_reg ? cfg_short_shift : 3'd0;
    assign t_w3_used = cfg_t_w3 >> shift;
    assign t_w4_used = cfg_t_w4 >> shift;
    reg [TW-1:0] gear_timer;

    // Gear 3 is tracking and never ends
    always @(*) begin
        case (gear_reg)
            2'd0:    gear_timer = cfg_gear_timer[0 +: TW];
            2'd1:    gear_timer = cfg_gear_timer[TW +: TW];
            2'd2:    gear_timer = cfg_gear_timer[2*TW +: TW];
            default: gear_timer = {TW{1'b1}};
        endcase
    end

    assign gear_time = gear_timer >> shift;

    // Window length or timeout
    reg [WIN_W-1:0] win_limit;

    always @(*) begin
        case (state_reg)
            ST_QUIET:  win_limit = {2'b00, cfg_t_quiet};
            ST_LISTEN: win_limit = {2'b00, cfg_t_w1};
            ST_W1:     win_limit = master_path || cfg_mode_100tx ? {2'b00, cfg_t_w1} :
                                   {2'b00, cfg_t_w1} + {2'b00, GUARD};
            ST_W2: begin
                if (master_path) begin
                    win_limit = {2'b00, cfg_t_w2sub} + {2'b00, cfg_t_w2} + {2'b00, GUARD} * 3;
                end else begin
                    win_limit = {2'b00, cfg_t_w2sub} + {2'b00, cfg_t_w2} + {2'b00, GUARD};
                end
            end
            ST_W3:     win_limit = master_path ? {2'b00, t_w3_used} :
                                   {2'b00, t_w3_used} + {2'b00, GUARD};
            ST_W4:     win_limit = {2'b00, t_w4_used};
            ST_DIAG:   win_limit = {2'b00, cfg_t_w3};
            default:   win_limit = {2'b00, cfg_t_ready};
        endcase
    end

    // Step length or minimum wait
    reg [TW-1:0] step_limit;

    always @(*) begin
        case (step_reg)
            STEP_GAP:    step_limit = GUARD;
            STEP_MEAS:   step_limit = cfg_t_w2sub;
            STEP_SETTLE: step_limit = SETTLE_MIN;
            STEP_SEARCH: step_limit = SETTLE_MIN;
            STEP_SNAP:   step_limit = cfg_t_ready;
            default:     step_limit = gear_time;
        endcase
    end

    wire win_expired;
    wire step_expired;
    wire clear_done;

    assign win_expired  = (win_count_reg >= win_limit);
    assign step_expired = (step_count_reg >= step_limit);
    assign clear_done   = (clear_count_reg == CLEAR_DONE);

    // Flag filter
    wire [3:0] flag_need;
    wire       flag_seen;
    wire       flag_value;

    assign flag_need  = (cfg_flag_filter == 4'd0) ? 4'd1 : cfg_flag_filter;
    assign flag_seen  = (flag_count_reg >= flag_need);
    assign flag_value = (state_reg == ST_READY) ? far_ready : far_short;

    // Handshake and monitor thresholds
    wire [4:0] ready_need;
    wire       ready_done;
    wire [3:0] quiet_need;
    wire [3:0] mse_need;

    assign ready_need = {1'b0, cfg_ready_k} + 5'd2;
    assign ready_done = (ready_count_reg >= ready_need);
    assign quiet_need = (cfg_marker_quiet == 4'd0) ? 4'd1 : cfg_marker_quiet;
    assign mse_need   = (cfg_mse_windows == 4'd0) ? 4'd1 : cfg_mse_windows;

    // Step in use
    wire in_run;
    wire gears_run;

    assign in_run = (step_reg == STEP_RUN);

    // Forced window and its first step
    reg [4:0] force_state;
    reg [2:0] force_step;

    always @(*) begin
        case (cfg_force_window)
            3'd1:    force_state = ST_W1;
            3'd2:    force_state = ST_W2;
            3'd3:    force_state = ST_W3;
            3'd4:    force_state = ST_W4;
            default: force_state = ST_LINK;
        endcase
    end

    always @(*) begin
        case (cfg_force_window)
            3'd1:    force_step = (master_path || held_attempt_reg) ? STEP_RUN : STEP_MEAS;
            3'd2:    force_step = !master_path ? STEP_GAP : held_attempt_reg ? STEP_RUN : STEP_MEAS;
            default: force_step = STEP_RUN;
        endcase
    end

    // Next state
    always @(*) begin
        state_next        = state_reg;
        step_next         = step_reg;
        window_enter      = 1'b0;
        step_enter        = 1'b0;
        restart           = 1'b0;
        restart_reason    = `ALP_RSN_NONE;
        agc_set_next      = 1'b0;
        search_start_next = 1'b0;
        dsk_start_next    = 1'b0;
        diag_snap_next    = 1'b0;

        case (state_reg)
            ST_IDLE: begin
                if (cfg_link_en) begin
                    state_next   = ST_QUIET;
                    step_next    = STEP_WAIT;
                    window_enter = 1'b1;
                end else if (diag_start_edge && !cfg_mode_100tx) begin
                    state_next   = ST_DIAG;
                    step_next    = STEP_WAIT;
                    window_enter = 1'b1;
                end
            end

            ST_QUIET: begin
                if (clear_done && win_expired) begin
                    if (cfg_force_en) begin
                        if (cfg_force_window >= 3'd1 && cfg_force_window <= 3'd5) begin
                            state_next   = force_state;
                            step_next    = force_step;
                            window_enter = 1'b1;
                            if (!master_path && !cfg_mode_100tx && cfg_force_window == 3'd1 &&
                                force_step == STEP_RUN) begin
                                dsk_start_next = 1'b1;
                            end
                        end
                    end else if (master_path) begin
                        state_next   = ST_W1;
                        step_next    = STEP_RUN;
                        window_enter = 1'b1;
                    end else begin
                        state_next   = ST_LISTEN;
                        step_next    = STEP_WAIT;
                        window_enter = 1'b1;
                    end
                end
            end

            ST_LISTEN: begin
                if (energy_all) begin
                    state_next   = ST_W1;
                    step_next    = held_attempt_reg ? STEP_RUN : STEP_MEAS;
                    window_enter = 1'b1;
                    if (held_attempt_reg && !cfg_mode_100tx) begin
                        dsk_start_next = 1'b1;
                    end
                end else if (win_expired) begin
                    restart        = 1'b1;
                    restart_reason = `ALP_RSN_ENERGY;
                end
            end

            ST_W1: begin
                if (master_path) begin
                    if (win_expired && !forced_reg) begin
                        state_next   = ST_W2;
                        step_next    = STEP_WAIT;
                        window_enter = 1'b1;
                    end
                end else begin
                    // Provisional PGA, then acquisition
                    if (step_reg == STEP_MEAS && step_expired) begin
                        step_next    = STEP_SETTLE;
                        step_enter   = 1'b1;
                        agc_set_next = 1'b1;
                    end else if (step_reg == STEP_SETTLE && step_expired && settled_all) begin
                        step_next  = STEP_RUN;
                        step_enter = 1'b1;
                        if (!cfg_mode_100tx) begin
                            search_start_next = 1'b1;
                            dsk_start_next    = 1'b1;
                        end
                    end

                    // Leave when the master goes silent
                    if (forced_reg) begin
                        state_next = state_reg;
                    end else if (cfg_mode_100tx) begin
                        if (win_expired) begin
                            if (in_run) begin
                                state_next     = ST_LINK;
                                step_next      = STEP_RUN;
                                window_enter   = 1'b1;
                                dsk_start_next = 1'b1;
                            end else begin
                                restart        = 1'b1;
                                restart_reason = `ALP_RSN_W1_TIMEOUT;
                            end
                        end
                    end else if (energy_none) begin
                        if (in_run && frame_seen_reg && (search_seen_reg || held_attempt_reg)) begin
                            state_next   = ST_W2;
                            step_next    = STEP_GAP;
                            window_enter = 1'b1;
                        end else begin
                            restart        = 1'b1;
                            restart_reason = `ALP_RSN_W1_TIMEOUT;
                        end
                    end else if (win_expired) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_W1_TIMEOUT;
                    end
                end
            end

            ST_W2: begin
                if (master_path) begin
                    // Far energy, PGA for the sum, phase search
                    case (step_reg)
                        STEP_WAIT: begin
                            if (energy_high_reg) begin
                                step_next      = held_attempt_reg ? STEP_RUN : STEP_MEAS;
                                step_enter     = 1'b1;
                                dsk_start_next = 1'b1;
                            end
                        end
                        STEP_MEAS: begin
                            if (step_expired) begin
                                step_next    = STEP_SETTLE;
                                step_enter   = 1'b1;
                                agc_set_next = 1'b1;
                            end
                        end
                        STEP_SETTLE: begin
                            if (step_expired && settled_all) begin
                                step_next         = STEP_SEARCH;
                                step_enter        = 1'b1;
                                search_start_next = 1'b1;
                            end
                        end
                        STEP_SEARCH: begin
                            if (step_expired && tim_search_done) begin
                                step_next  = STEP_RUN;
                                step_enter = 1'b1;
                            end
                        end
                        default: begin
                            if (energy_none && !forced_reg) begin
                                state_next   = ST_W3;
                                step_next    = STEP_RUN;
                                window_enter = 1'b1;
                            end
                        end
                    endcase
                    if (win_expired && !forced_reg && state_next == ST_W2) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_W2_TIMEOUT;
                    end
                end else begin
                    // Gap, own echo, PGA for the sum, canceller training
                    case (step_reg)
                        STEP_GAP: begin
                            if (step_expired) begin
                                step_next  = STEP_MEAS;
                                step_enter = 1'b1;
                            end
                        end
                        STEP_MEAS: begin
                            if (step_expired) begin
                                step_next    = held_attempt_reg ? STEP_RUN : STEP_SETTLE;
                                step_enter   = 1'b1;
                                agc_set_next = !held_attempt_reg;
                            end
                        end
                        STEP_SETTLE: begin
                            if (step_expired && settled_all) begin
                                step_next  = STEP_RUN;
                                step_enter = 1'b1;
                            end
                        end
                        default: begin
                            step_next = step_reg;
                        end
                    endcase
                    if (win_expired && !forced_reg) begin
                        if (in_run) begin
                            state_next     = ST_W3;
                            step_next      = STEP_RUN;
                            window_enter   = 1'b1;
                            dsk_start_next = 1'b1;
                        end else begin
                            restart        = 1'b1;
                            restart_reason = `ALP_RSN_W2_TIMEOUT;
                        end
                    end
                end
            end

            ST_W3: begin
                if (!forced_reg) begin
                    if (!master_path && energy_high_reg && energy_none) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_ENERGY;
                    end else if (win_expired) begin
                        if (master_path || energy_high_reg) begin
                            state_next   = ST_W4;
                            step_next    = STEP_RUN;
                            window_enter = 1'b1;
                        end else begin
                            restart        = 1'b1;
                            restart_reason = `ALP_RSN_ENERGY;
                        end
                    end
                end
            end

            ST_W4: begin
                if (win_expired && !forced_reg) begin
                    state_next     = ST_READY;
                    step_next      = STEP_RUN;
                    window_enter   = 1'b1;
                    dsk_start_next = 1'b1;
                end
            end

            ST_READY: begin
                if (dsk_fail_skew) begin
                    restart        = 1'b1;
                    restart_reason = `ALP_RSN_SKEW;
                end else if (dsk_fail_timeout) begin
                    restart        = 1'b1;
                    restart_reason = `ALP_RSN_MARKER;
                end else if (ready_done) begin
                    state_next   = ST_LINK;
                    window_enter = 1'b1;
                end else if (win_expired) begin
                    restart        = 1'b1;
                    restart_reason = `ALP_RSN_READY_TIMEOUT;
                end
            end

            ST_LINK: begin
                if (!forced_reg) begin
                    if (!energy_all) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_ENERGY;
                    end else if (mse_bad_reg >= mse_need) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_MSE;
                    end else if (!cfg_mode_100tx && armed_reg && marker_seen) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_LINK_MARKER;
                    end else if (!cfg_mode_100tx && !armed_reg && win_expired) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_MARKER_STUCK;
                    end
                end
            end

            ST_DIAG: begin
                case (step_reg)
                    STEP_WAIT: begin
                        if (clear_done) begin
                            step_next    = STEP_RUN;
                            step_enter   = 1'b1;
                            window_enter = 1'b1;
                        end
                    end
                    STEP_RUN: begin
                        if (win_expired) begin
                            step_next      = STEP_SNAP;
                            step_enter     = 1'b1;
                            diag_snap_next = 1'b1;
                        end
                    end
                    default: begin
                        if (diag_done || step_expired) begin
                            state_next   = ST_IDLE;
                            window_enter = 1'b1;
                        end
                    end
                endcase
                if (cfg_link_en) begin
                    state_next   = ST_QUIET;
                    window_enter = 1'b1;
                end
            end

            default: begin
                state_next   = ST_IDLE;
                window_enter = 1'b1;
            end
        endcase

        // Software controls override the window
        if (state_reg != ST_IDLE && state_reg != ST_DIAG) begin
            if (!cfg_link_en) begin
                state_next        = ST_IDLE;
                step_next         = STEP_WAIT;
                window_enter      = 1'b1;
                restart           = 1'b0;
                agc_set_next      = 1'b0;
                search_start_next = 1'b0;
                dsk_start_next    = 1'b0;
            end else if (restart_edge || force_edge) begin
                restart        = 1'b1;
                restart_reason = `ALP_RSN_SOFTWARE;
            end
        end

        // Restart through the quiet state
        if (restart) begin
            state_next        = ST_QUIET;
            step_next         = STEP_WAIT;
            window_enter      = 1'b1;
            agc_set_next      = 1'b0;
            search_start_next = 1'b0;
            dsk_start_next    = 1'b0;
        end
    end

    // State, steps and timers
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= ST_IDLE;
            step_reg         <= STEP_WAIT;
            prescale_reg     <= {FRAME_W{1'b0}};
            win_count_reg    <= {WIN_W{1'b0}};
            step_count_reg   <= {TW{1'b0}};
            gear_reg         <= {GW{1'b0}};
            clear_count_reg  <= 4'd0;
            restart_d_reg    <= 1'b0;
            diag_start_d_reg <= 1'b0;
            force_d_reg      <= 1'b0;
        end else begin
            state_reg        <= state_next;
            step_reg         <= window_enter || step_enter ? step_next : step_reg;
            prescale_reg     <= prescale_reg + 1'b1;
            restart_d_reg    <= cfg_restart;
            diag_start_d_reg <= cfg_diag_start;
            force_d_reg      <= cfg_force_en;

            // Count window time in units
            if (window_enter) begin
                win_count_reg <= {WIN_W{1'b0}};
            end else if (unit_tick && win_count_reg != {WIN_W{1'b1}}) begin
                win_count_reg <= win_count_reg + 1'b1;
            end

            // Count step and gear time in units
            if (window_enter || step_enter) begin
                step_count_reg <= {TW{1'b0}};
                gear_reg       <= {GW{1'b0}};
            end else if (gears_run && step_expired && gear_reg != GEAR_TRACK) begin
                step_count_reg <= {TW{1'b0}};
                gear_reg       <= gear_reg + 1'b1;
            end else if (unit_tick && step_count_reg != {TW{1'b1}}) begin
                step_count_reg <= step_count_reg + 1'b1;
            end

            // Clear the banks at the quiet and diagnostic entries
            if (state_next != state_reg && (state_next == ST_QUIET || state_next == ST_DIAG)) begin
                clear_count_reg <= 4'd0;
            end else if (clear_count_reg != CLEAR_DONE) begin
                clear_count_reg <= clear_count_reg + 1'b1;
            end

            if (window_enter && (state_next == ST_READY || state_next == ST_LINK)) begin
                gear_reg <= GEAR_TRACK;
            end
        end
    end

    // Attempt, held state and short retrain
    wire enter_quiet;
    wire enter_link;
    wire leave_link;

    assign enter_quiet = window_enter && (state_next == ST_QUIET);
    assign held_failed = restart && held_attempt_reg && (state_reg != ST_LINK);
    assign enter_link  = window_enter && (state_next == ST_LINK);
    assign leave_link  = (state_reg == ST_LINK) && (state_next != ST_LINK);

    always @(posedge clk) begin
        if (!rst_n) begin
            forced_reg       <= 1'b0;
            held_attempt_reg <= 1'b0;
            held_ok_reg      <= 1'b0;
            loaded_stale_reg <= 1'b0;
            short_mode_reg   <= 1'b0;
            short_seen_reg   <= 1'b0;
            reason_reg       <= `ALP_RSN_NONE;
        end else begin
            // Choose the attempt, never a held one after a failed held attempt
            if (enter_quiet) begin
                held_attempt_reg <= attempt_held;
                forced_reg       <= 1'b0;
                short_mode_reg   <= 1'b0;
                short_seen_reg   <= 1'b0;
                if (attempt_loaded) begin
                    loaded_stale_reg <= 1'b1;
                end
                if (!attempt_held) begin
                    held_ok_reg <= 1'b0;
                end
            end else if (window_enter && state_next == ST_DIAG) begin
                held_attempt_reg <= 1'b0;
                held_ok_reg      <= 1'b0;
            end else if (window_enter && state_reg == ST_QUIET) begin
                forced_reg <= cfg_force_en;
            end

            if (!cfg_held_valid) begin
                loaded_stale_reg <= 1'b0;
            end

            if (enter_link) begin
                held_ok_reg <= 1'b1;
            end

            // Short retrain exchange
            if (state_reg == ST_W2 && master_path && flag_seen) begin
                short_seen_reg <= 1'b1;
            end
            if (window_enter && state_reg == ST_W2 && state_next == ST_W3 && master_path) begin
                short_mode_reg <= held_attempt_reg && (short_seen_reg || flag_seen);
            end
            if (state_reg == ST_W3 && !master_path && held_attempt_reg && flag_seen) begin
                short_mode_reg <= 1'b1;
            end

            if (restart) begin
                reason_reg <= restart_reason;
            end
        end
    end

    // Far-end observations within a window
    always @(posedge clk) begin
        if (!rst_n) begin
            flag_count_reg  <= 4'd0;
            frame_seen_reg  <= 1'b0;
            search_seen_reg <= 1'b0;
            energy_low_reg  <= 1'b0;
            energy_high_reg <= 1'b0;
            dsk_seen_reg    <= 1'b0;
            own_ready_reg   <= 1'b0;
            ready_count_reg <= 5'd0;
        end else if (window_enter) begin
            flag_count_reg  <= 4'd0;
            frame_seen_reg  <= 1'b0;
            search_seen_reg <= 1'b0;
            energy_low_reg  <= 1'b0;
            energy_high_reg <= 1'b0;
            dsk_seen_reg    <= 1'b0;
            own_ready_reg   <= 1'b0;
            ready_count_reg <= 5'd0;
        end else begin
            // Filter the far flag
            if (far_flags_valid && !flag_seen) begin
                flag_count_reg <= flag_value ? flag_count_reg + 1'b1 : 4'd0;
            end

            if (far_flags_valid) begin
                frame_seen_reg <= 1'b1;
            end

            if (tim_search_done && in_run && step_count_reg >= SETTLE_MIN) begin
                search_seen_reg <= 1'b1;
            end

            // See the far energy go away, then come back
            if (energy_none) begin
                energy_low_reg <= 1'b1;
            end
            if (energy_low_reg && energy_all) begin
                energy_high_reg <= 1'b1;
            end

            // Own receiver ready, then the flag periods
            if (state_reg == ST_READY && dsk_done && win_count_reg != {WIN_W{1'b0}}) begin
                dsk_seen_reg <= 1'b1;
            end
            if (state_reg == ST_READY && dsk_seen_reg && mse_ok_reg) begin
                own_ready_reg <= 1'b1;
            end
            if (own_ready_reg && flag_seen && frame_tick && !ready_done) begin
                ready_count_reg <= ready_count_reg + 1'b1;
            end
        end
    end

    // MSE and training-frame monitor
    always @(posedge clk) begin
        if (!rst_n) begin
            mse_ok_reg      <= 1'b0;
            mse_bad_reg     <= 4'd0;
            quiet_count_reg <= 4'd0;
            armed_reg       <= 1'b0;
        end else begin
            if (enter_quiet) begin
                mse_ok_reg <= 1'b0;
            end else if (mse_valid) begin
                mse_ok_reg <= ~|mse_over;
            end

            if (enter_link) begin
                mse_bad_reg <= 4'd0;
            end else if (mse_valid && state_reg == ST_LINK) begin
                if (|mse_over) begin
                    mse_bad_reg <= (mse_bad_reg == 4'hf) ? mse_bad_reg : mse_bad_reg + 1'b1;
                end else begin
                    mse_bad_reg <= 4'd0;
                end
            end

            // Arm the frame check after frames stop
            if (enter_link) begin
                quiet_count_reg <= 4'd0;
                armed_reg       <= 1'b0;
            end else if (state_reg == ST_LINK && !armed_reg) begin
                if (marker_seen) begin
                    quiet_count_reg <= 4'd0;
                end else if (frame_tick) begin
                    quiet_count_reg <= quiet_count_reg + 1'b1;
                end
                if (quiet_count_reg >= quiet_need) begin
                    armed_reg <= 1'b1;
                end
            end
        end
    end

    // Pulses
    always @(posedge clk) begin
        if (!rst_n) begin
            agc_clear_reg    <= 1'b0;
            held_load_reg    <= 1'b0;
            agc_set_reg      <= 1'b0;
            search_start_reg <= 1'b0;
            dsk_start_reg    <= 1'b0;
            diag_snap_reg    <= 1'b0;
            ev_link_up_reg   <= 1'b0;
            ev_link_down_reg <= 1'b0;
            ev_restart_reg   <= 1'b0;
        end else begin
            agc_clear_reg    <= enter_quiet && !attempt_held;
            held_load_reg    <= enter_quiet && attempt_loaded;
            agc_set_reg      <= agc_set_next;
            search_start_reg <= search_start_next;
            dsk_start_reg    <= dsk_start_next;
            diag_snap_reg    <= diag_snap_next;
            ev_link_up_reg   <= enter_link;
            ev_link_down_reg <= leave_link;
            ev_restart_reg   <= restart;
        end
    end

    // Window outputs
    alp_seq_out u_out (
        .cfg_role_master (cfg_role_master),
        .cfg_mode_100tx  (cfg_mode_100tx),
        .cfg_rx_pair     (cfg_rx_pair),
        .cfg_diag_pair   (cfg_diag_pair),
        .cfg_gear        (cfg_gear),
        .cfg_gear_manual (cfg_gear_manual),
        .cfg_gear_force  (cfg_gear_force),
        .bank_valid      (bank_valid),
        .state           (state_reg),
        .step            (step_reg),
        .gear_count      (gear_reg),
        .held_attempt    (held_attempt_reg),
        .short_mode      (short_mode_reg),
        .clear_count     (clear_count_reg),
        .gears_run       (gears_run),
        .tx_mode         (tx_mode),
        .tx_short_flag   (tx_short_flag),
        .tx_silence      (tx_silence),
        .ec_adapt        (ec_adapt),
        .next_adapt      (next_adapt),
        .ffe_adapt       (ffe_adapt),
        .dfe_adapt       (dfe_adapt),
        .canc_off        (canc_off),
        .coef_clear      (coef_clear),
        .bank_cleared    (bank_cleared),
        .ec_mu           (ec_mu),
        .next_mu         (next_mu),
        .ffe_mu          (ffe_mu),
        .dfe_mu          (dfe_mu),
        .agc_mu          (agc_mu),
        .blw_mu          (blw_mu),
        .tim_kp          (tim_kp),
        .tim_ki          (tim_ki),
        .agc_meas_echo   (agc_meas_echo),
        .agc_meas_far    (agc_meas_far),
        .fine_run        (fine_run),
        .blw_run         (blw_run),
        .tim_loop_run    (tim_loop_run),
        .tim_loop_hold   (tim_loop_hold),
        .gear            (gear)
    );

    // Pulses and flags
    assign tx_ready_flag    = own_ready_reg;
    assign agc_clear        = agc_clear_reg;
    assign agc_set          = agc_set_reg;
    assign held_load        = held_load_reg;
    assign tim_search_start = search_start_reg;
    assign dsk_start        = dsk_start_reg;
    assign diag_snap_req    = diag_snap_reg;
    assign diag_busy        = (state_reg == ST_DIAG);
    assign rx_enable        = (state_reg == ST_LINK);

    // Status
    assign seq_idle     = (state_reg == ST_IDLE) && !cfg_link_en;
    assign state        = state_reg;
    assign reason       = reason_reg;
    assign link_up      = (state_reg == ST_LINK);
    assign ev_link_up   = ev_link_up_reg;
    assign ev_link_down = ev_link_down_reg;
    assign ev_restart   = ev_restart_reg;

endmodule
