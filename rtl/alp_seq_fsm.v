// Sequencer window state machine

`include "alp_defines.vh"
`include "alp_seq_states.vh"

module alp_seq_fsm (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   apb_rst_n,
    input  wire                   cfg_link_en,
    input  wire                   cfg_role_master,
    input  wire                   cfg_retrain_held,
    input  wire                   cfg_use_loaded,
    input  wire                   cfg_held_valid,
    input  wire                   cfg_restart,
    input  wire                   cfg_mode_100tx,
    input  wire [1:0]             cfg_rx_pair,
    input  wire                   cfg_force_en,
    input  wire [2:0]             cfg_force_window,
    input  wire                   cfg_diag_start,
    input  wire [`ALP_PGA_W-1:0]  cfg_diag_pga,
    input  wire [`ALP_PAIRS-1:0]  energy_det,
    input  wire [`ALP_PAIRS-1:0]  agc_settled,
    input  wire                   dsk_fail_skew,
    input  wire                   dsk_fail_timeout,
    input  wire                   far_flags_valid,
    input  wire                   diag_done,
    input  wire                   scan_done,
    input  wire                   win_expired,
    input  wire                   step_expired,
    input  wire                   w3_wait_over,
    input  wire                   clear_done,
    input  wire                   flag_seen,
    input  wire                   ready_done,
    input  wire                   armed,
    input  wire                   mse_lost,
    input  wire                   clip_lost,
    input  wire                   marker_lost,
    input  wire                   canc_train,
    input  wire                   acq_over,
    input  wire                   acq_done,
    input  wire                   acq_failed,
    input  wire                   acq_clear_hold,
    input  wire                   config_change,
    output wire                   master_path,
    output wire [`ALP_PAIRS-1:0]  used_pairs,
    output wire [4:0]             state,
    output wire [4:0]             state_next_out,
    output wire [2:0]             step,
    output wire                   window_enter_out,
    output wire                   step_enter_out,
    output wire                   enter_quiet,
    output wire                   enter_link,
    output wire                   held_attempt,
    output wire                   short_mode,
    output wire                   gain_hold,
    output wire                   agc_clear,
    output wire                   agc_set,
    output wire                   held_load,
    output wire                   dsk_start,
    output wire                   diag_snap_req,
    output wire                   diag_ext,
    output wire                   diag_result,
    output wire                   diag_gain,
    output wire [`ALP_PGA_W-1:0]  diag_pga,
    output wire                   acq_run,
    output wire                   acq_freeze,
    output wire [`ALP_RSN_W-1:0]  reason,
    output wire                   ev_link_up,
    output wire                   ev_link_down,
    output wire                   ev_restart
);

    localparam integer NP = `ALP_PAIRS;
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
    localparam [2:0] STEP_RUN = `ALP_SEQ_STEP_RUN;
    localparam [2:0] STEP_SNAP = `ALP_SEQ_STEP_SNAP;

    // Control registers
    reg  [4:0]       state_reg;
    reg  [4:0]       state_next;
    reg  [2:0]       step_reg;
    reg  [2:0]       step_next;
    reg  [RSN_W-1:0] reason_reg;
    reg              restart_d_reg;
    reg              diag_start_d_reg;
    reg              diag_ext_reg;
    reg              diag_scanned_reg;
    reg              diag_stop_reg;
    reg              diag_gain_reg;
    reg  [`ALP_PGA_W-1:0] diag_pga_reg;
    reg              force_d_reg;
    reg              forced_reg;
    reg              held_attempt_reg;
    reg              held_ok_reg;
    reg              loaded_stale_reg;
    reg              short_mode_reg;
    reg              short_seen_reg;
    reg              frame_seen_reg;
    reg              energy_low_reg;
    reg              energy_high_reg;
    reg              far_quiet_reg;
    reg              gain_hold_reg;
    reg  [1:0]       far_step_reg;

    // Registered pulses
    reg              agc_clear_reg;
    reg              held_load_reg;
    reg              agc_set_reg;
    reg              dsk_start_reg;
    reg              diag_snap_reg;
    reg              ev_link_up_reg;
    reg              ev_link_down_reg;
    reg              ev_restart_reg;

    // Decisions of this clock
    reg              window_enter;
    reg              step_enter;
    reg              restart;
    reg  [RSN_W-1:0] restart_reason;
    reg              agc_set_next;
    reg              dsk_start_next;
    reg              diag_snap_next;

    // Role and pairs in use
    wire [NP-1:0] rx_onehot;
    wire          energy_all;
    wire          energy_any;
    wire          energy_none;
    wire          settled_all;

    assign master_path = cfg_role_master && !cfg_mode_100tx;
    assign rx_onehot   = 4'b0001 << cfg_rx_pair;
    assign used_pairs  = cfg_mode_100tx ? rx_onehot : {NP{1'b1}};
    assign energy_all  = &(energy_det | ~used_pairs);
    assign energy_none = ~|(energy_det & used_pairs);
    assign energy_any  = !energy_none;
    assign settled_all = &(agc_settled | ~used_pairs);

    // Edges of the command inputs
    wire restart_edge;
    wire diag_start_edge;
    wire force_edge;

    assign restart_edge    = cfg_restart && !restart_d_reg;
    assign diag_start_edge = cfg_diag_start && !diag_start_d_reg;
    assign force_edge      = cfg_force_en != force_d_reg;

    // Diagnostic pass that ends with its scan, a start refused in 100BASE-TX mode, and the stop of an
    // APB reset
    wire diag_enter;
    wire diag_next_pass;
    wire diag_refused;
    wire diag_stop;

    assign diag_enter = window_enter && (state_reg == ST_IDLE) && (state_next == ST_DIAG);

    assign diag_next_pass = (state_reg == ST_DIAG) && (step_reg == STEP_SNAP) && diag_done && !diag_ext_reg &&
                            diag_scanned_reg;

    assign diag_refused = diag_start_edge && cfg_mode_100tx;
    assign diag_stop    = diag_stop_reg || !apb_rst_n;

    // Attempt type at the quiet entry
    wire use_loaded;
    wire held_wanted;
    wire held_failed;
    wire attempt_held;
    wire attempt_loaded;

    assign use_loaded     = cfg_use_loaded && cfg_held_valid && !loaded_stale_reg;
    assign held_wanted    = use_loaded || (cfg_retrain_held && held_ok_reg && !config_change);
    assign attempt_held   = held_wanted && !held_failed;
    assign attempt_loaded = use_loaded && !held_failed;

    // Step in use, and the last part of the far-end measurement
    localparam [1:0] FAR_LAST = (1 << `ALP_SEQ_FAR_STEPS_LOG2) - 1;

    wire in_run;
    wire far_last;

    assign in_run   = (step_reg == STEP_RUN);
    assign far_last = (far_step_reg == FAR_LAST);

    // Acquisition steps: the slave's W1 and the master's W2, in every attempt
    wire acq_window;

    assign acq_window = (master_path && state_reg == ST_W2) || (!master_path && state_reg == ST_W1);
    assign acq_run    = acq_window && in_run;
    assign acq_freeze = acq_run && !master_path && acq_over;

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
        dsk_start_next    = 1'b0;
        diag_snap_next    = 1'b0;

        case (state_reg)
            ST_IDLE: begin
                if (cfg_link_en) begin
                    state_next   = ST_QUIET;
                    step_next    = STEP_WAIT;
                    window_enter = 1'b1;
                end else if (diag_start_edge && !cfg_mode_100tx && apb_rst_n) begin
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
                if (energy_all && far_quiet_reg) begin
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
                    end else if (step_reg == STEP_SETTLE && step_expired && settled_all && !far_last) begin
                        step_next  = STEP_MEAS;
                        step_enter = 1'b1;
                    end else if (step_reg == STEP_SETTLE && step_expired && settled_all) begin
                        step_next  = STEP_RUN;
                        step_enter = 1'b1;
                        if (!cfg_mode_100tx) begin
                            dsk_start_next = 1'b1;
                        end
                    end

                    // Leave when the master goes silent
                    if (forced_reg) begin
                        state_next = state_reg;
                    end else if (acq_run && (acq_failed || (acq_over && !acq_done))) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_ACQ;
                    end else if (cfg_mode_100tx) begin
                        if (win_expired) begin
                            if (in_run && acq_done) begin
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
                        if (in_run && frame_seen_reg && acq_done) begin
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
                    // Far energy, PGA for the sum, acquisition
                    case (step_reg)
                        STEP_WAIT: begin
                            if (energy_low_reg && energy_any) begin
                                step_next      = held_attempt_reg ? STEP_RUN : STEP_MEAS;
                                step_enter     = 1'b1;
                                dsk_start_next = 1'b1;
                            end else if (step_expired && !forced_reg) begin
                                restart        = 1'b1;
                                restart_reason = `ALP_RSN_W2_TIMEOUT;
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
                            if (step_expired && settled_all && !far_last) begin
                                step_next  = STEP_MEAS;
                                step_enter = 1'b1;
                            end else if (step_expired && settled_all) begin
                                step_next  = STEP_RUN;
                                step_enter = 1'b1;
                            end
                        end
                        default: begin
                            // A failed start waits, silent, for the end of the slave's transmission
                            if (energy_none && !forced_reg) begin
                                if (acq_done) begin
                                    state_next   = ST_W3;
                                    step_next    = STEP_RUN;
                                    window_enter = 1'b1;
                                end else begin
                                    restart        = 1'b1;
                                    restart_reason = `ALP_RSN_ACQ;
                                end
                            end
                        end
                    endcase
                    // Give a start that has not passed its own reason, also when the timer ends the wait
                    if (win_expired && !forced_reg && state_next == ST_W2 && !restart) begin
                        restart        = 1'b1;
                        restart_reason = (in_run && !acq_done) ? `ALP_RSN_ACQ : `ALP_RSN_W2_TIMEOUT;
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
                    if (!master_path && ((energy_high_reg && energy_none) || (!energy_high_reg && w3_wait_over))) begin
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
                end else if (!energy_all) begin
                    restart        = 1'b1;
                    restart_reason = `ALP_RSN_ENERGY;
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
                    end else if (mse_lost) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_MSE;
                    end else if (clip_lost) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_CLIP;
                    end else if (marker_lost) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_LINK_MARKER;
                    end else if (!cfg_mode_100tx && !armed && win_expired) begin
                        restart        = 1'b1;
                        restart_reason = `ALP_RSN_MARKER_STUCK;
                    end
                end
            end

            ST_DIAG: begin
                case (step_reg)
                    STEP_WAIT: begin
                        if (clear_done && step_expired) begin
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
                        // Run the second pass on the extended line, then return
                        if (diag_next_pass) begin
                            step_next    = STEP_WAIT;
                            window_enter = 1'b1;
                        end else if (diag_done || step_expired) begin
                            state_next   = ST_IDLE;
                            window_enter = 1'b1;
                        end
                    end
                endcase

                // Leave on link enable, or for idle after an APB reset once a clear that has begun is reported
                if (cfg_link_en) begin
                    state_next   = ST_QUIET;
                    window_enter = 1'b1;
                end else if (diag_stop && (step_reg != STEP_WAIT || clear_done)) begin
                    state_next     = ST_IDLE;
                    step_next      = STEP_WAIT;
                    window_enter   = 1'b1;
                    diag_snap_next = 1'b0;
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
                // Finish a quiet-state bank clear, and the first four clocks of an acquisition clear, before
                // idle. A cut clear would leave a bank partly cleared with its valid bit set, and a preload
                // could start beside it.
                if ((state_reg != ST_QUIET || clear_done) && !acq_clear_hold) begin
                    state_next        = ST_IDLE;
                    step_next         = STEP_WAIT;
                    window_enter      = 1'b1;
                    restart           = 1'b0;
                    agc_set_next      = 1'b0;
                    dsk_start_next    = 1'b0;
                end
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
            dsk_start_next    = 1'b0;
        end
    end

    // State and step
    always @(posedge clk) begin
        if (!rst_n) begin
            state_reg        <= ST_IDLE;
            step_reg         <= STEP_WAIT;
            restart_d_reg    <= 1'b0;
            diag_start_d_reg <= 1'b0;
            force_d_reg      <= 1'b0;
        end else begin
            state_reg        <= state_next;
            step_reg         <= window_enter || step_enter ? step_next : step_reg;
            restart_d_reg    <= cfg_restart;
            diag_start_d_reg <= cfg_diag_start;
            force_d_reg      <= cfg_force_en;
        end
    end

    // Attempt, held state and short retrain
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

            // End the held state when its banks or its meaning go. An APB reset clears every bank valid bit,
            // and a new role, mode or receive pair changes what the held codes and banks stand for.
            if (!apb_rst_n || config_change) begin
                held_ok_reg <= 1'b0;
            end else if (enter_link) begin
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

    // Diagnostic pass, the second one on the extended line. A completion whose scan did not end, because
    // a reset aborted it, ends the diagnostic.
    always @(posedge clk) begin
        if (!rst_n || state_reg != ST_DIAG) begin
            diag_ext_reg     <= 1'b0;
            diag_scanned_reg <= 1'b0;
            diag_stop_reg    <= 1'b0;
        end else begin
            if (diag_next_pass) begin
                diag_ext_reg <= 1'b1;
            end
            if (!apb_rst_n) begin
                diag_stop_reg <= 1'b1;
            end
            diag_scanned_reg <= (diag_scanned_reg || scan_done) && !(window_enter || step_enter);
        end
    end

    // Keep the diagnostic's gain until the next attempt clears or loads the AGC, because the gain
    // hold of the trained canceller lasts until then
    always @(posedge clk) begin
        if (!rst_n || enter_quiet) begin
            diag_gain_reg <= 1'b0;
        end else if (diag_enter) begin
            diag_gain_reg <= 1'b1;
        end
    end

    always @(posedge clk) begin
        if (!rst_n) begin
            diag_pga_reg <= {`ALP_PGA_W{1'b0}};
        end else if (diag_enter) begin
            diag_pga_reg <= cfg_diag_pga;
        end
    end

    // Far-end observations within a window, and the parts of the far-end measurement
    always @(posedge clk) begin
        if (!rst_n || window_enter) begin
            far_step_reg    <= 2'd0;
            frame_seen_reg  <= 1'b0;
            energy_low_reg  <= 1'b0;
            energy_high_reg <= 1'b0;
        end else begin
            if (step_enter && step_reg == STEP_SETTLE && step_next == STEP_MEAS) begin
                far_step_reg <= far_step_reg + 1'b1;
            end

            if (far_flags_valid) begin
                frame_seen_reg <= 1'b1;
            end

            // See the far energy go away, then come back
            if (energy_none) begin
                energy_low_reg <= 1'b1;
            end
            if (energy_low_reg && energy_all) begin
                energy_high_reg <= 1'b1;
            end
        end
    end

    // A slave that restarts while the master still sends its W1 must wait for the next one, so it listens
    // only once it has seen the far end silent since its quiet entry. A 100BASE-TX partner never goes silent.
    always @(posedge clk) begin
        if (!rst_n || enter_quiet) begin
            far_quiet_reg <= cfg_mode_100tx;
        end else if ((state_reg == ST_QUIET || state_reg == ST_LISTEN) && (energy_none || cfg_mode_100tx)) begin
            far_quiet_reg <= 1'b1;
        end
    end

    // Freeze the gain from the first canceller training until the next attempt
    always @(posedge clk) begin
        if (!rst_n) begin
            gain_hold_reg <= 1'b0;
        end else if (window_enter && (state_next == ST_QUIET || state_next == ST_IDLE)) begin
            gain_hold_reg <= 1'b0;
        end else if (canc_train) begin
            gain_hold_reg <= 1'b1;
        end
    end

    // Pulses
    always @(posedge clk) begin
        if (!rst_n) begin
            agc_clear_reg    <= 1'b0;
            held_load_reg    <= 1'b0;
            agc_set_reg      <= 1'b0;
            dsk_start_reg    <= 1'b0;
            diag_snap_reg    <= 1'b0;
            ev_link_up_reg   <= 1'b0;
            ev_link_down_reg <= 1'b0;
            ev_restart_reg   <= 1'b0;
        end else begin
            agc_clear_reg    <= (enter_quiet && !attempt_held) || diag_enter;
            held_load_reg    <= enter_quiet && attempt_loaded;
            agc_set_reg      <= agc_set_next;
            dsk_start_reg    <= dsk_start_next;
            diag_snap_reg    <= diag_snap_next;
            ev_link_up_reg   <= enter_link;
            ev_link_down_reg <= leave_link;
            ev_restart_reg   <= restart;
        end
    end

    assign state            = state_reg;
    assign state_next_out   = state_next;
    assign step             = step_reg;
    assign window_enter_out = window_enter;
    assign step_enter_out   = step_enter;
    assign held_attempt     = held_attempt_reg;
    assign short_mode       = short_mode_reg;
    assign gain_hold        = gain_hold_reg || canc_train;
    assign agc_clear        = agc_clear_reg;
    assign agc_set          = agc_set_reg;
    assign held_load        = held_load_reg;
    assign dsk_start        = dsk_start_reg;
    assign diag_snap_req    = diag_snap_reg;
    assign diag_ext         = diag_ext_reg;
    assign diag_result      = (diag_done && !diag_next_pass) || diag_refused;
    assign diag_gain        = diag_gain_reg;
    assign diag_pga         = diag_pga_reg;
    assign reason           = reason_reg;
    assign ev_link_up       = ev_link_up_reg;
    assign ev_link_down     = ev_link_down_reg;
    assign ev_restart       = ev_restart_reg;

endmodule
