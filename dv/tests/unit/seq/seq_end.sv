// One end of the sequencer testbench

`include "alp_defines.vh"

module seq_end #(
    parameter string NAME = "end"
) (
    input  wire       clk,
    input  wire [1:0] far_tx_mode,
    input  wire       far_ready_flag,
    input  wire       far_short_flag,
    input  wire       far_eot_flag,
    input  wire       line_on,
    output wire [1:0] tx_mode,
    output wire       tx_ready_flag,
    output wire       tx_short_flag,
    output wire       tx_eot_flag
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer NF = `ALP_FILTERS;
    localparam integer LINE_DELAY = 16;
    localparam integer ED_WINDOW = 256;
    localparam integer TRAIN_CLKS = 300;
    localparam integer ECHO_CLKS = 200;
    localparam integer SETTLE_CLKS = 20;
    localparam integer DSK_FRAMES = 3;
    localparam integer MSE_PERIOD = 2048;
    localparam integer GAP_CLKS = 1024;
    localparam [15:0] MSE_GOOD = 16'd100;
    localparam [15:0] MSE_BAD = 16'd5000;

    // Controls set by the test
    reg                       rst_n = 1'b0;
    reg                       apb_rst_n = 1'b1;
    reg                       cfg_link_en = 1'b0;
    reg                       cfg_role_master = 1'b0;
    reg                       cfg_retrain_held = 1'b0;
    reg                       cfg_use_loaded = 1'b0;
    reg                       cfg_held_valid = 1'b0;
    reg                       cfg_restart = 1'b0;
    reg                       cfg_mode_100tx = 1'b0;
    reg  [1:0]                cfg_rx_pair = 2'd1;
    reg  [3:0]                cfg_flag_filter = 4'd2;
    reg  [3:0]                cfg_ready_k = 4'd4;
    reg  [3:0]                cfg_mse_windows = 4'd2;
    reg  [3:0]                cfg_marker_quiet = 4'd3;
    reg  [2:0]                cfg_short_shift = 3'd1;
    reg  [15:0]               cfg_t_quiet = 16'd128;
    reg  [15:0]               cfg_t_w1 = 16'd200;
    reg  [15:0]               cfg_t_w2 = 16'd200;
    reg  [15:0]               cfg_t_w2sub = 16'd16;
    reg  [15:0]               cfg_t_w3 = 16'd200;
    reg  [15:0]               cfg_t_w4 = 16'd200;
    reg  [15:0]               cfg_t_ready = 16'd400;
    reg  [15:0]               cfg_t_w2wait = 16'd192;
    reg  [127:0]              cfg_gear = {32'h4444_4444, 32'h3333_3333, 32'h2222_2222, 32'h1111_1111};
    reg  [47:0]               cfg_gear_timer = {16'd16, 16'd16, 16'd16};
    reg  [15:0]               cfg_err_shift_gear = {4'd7, 4'd6, 4'd5, 4'd4};
    reg                       cfg_gear_manual = 1'b0;
    reg  [1:0]                cfg_gear_force = 2'd0;
    reg                       cfg_force_en = 1'b0;
    reg  [2:0]                cfg_force_window = 3'd0;
    reg  [15:0]               cfg_mse_thresh = 16'd1000;
    reg                       cfg_diag_start = 1'b0;
    reg  [1:0]                cfg_diag_pair = 2'd2;
    reg  [4:0]                cfg_diag_pga = 5'd3;
    reg                       cfg_diag_ext_en = 1'b1;
    reg  [1:0]                cfg_diag_ext_pair = 2'd1;
    reg                       cfg_pga_manual_en = 1'b0;
    reg  [4:0]                cfg_pga_manual = 5'd20;

    // Environment knobs
    reg                       block_flags = 1'b0;
    reg                       block_eot = 1'b0;
    reg                       inject_clip = 1'b0;
    reg                       inject_skew = 1'b0;
    reg                       inject_dsk_timeout = 1'b0;
    reg                       inject_marker = 1'b0;
    reg  [NP-1:0]             acq_collapse = '0;
    reg  [NP-1:0]             dead_pairs = '0;
    reg  [NP-1:0]             stuck_pairs = '0;
    reg                       diag_never = 1'b0;
    reg                       diag_abort = 1'b0;
    reg                       mse_force_bad = 1'b0;
    integer                   mse_good_delay = 0;
    integer                   late_marker_clks = 0;

    // Model state
    reg  [NP-1:0]             energy_det;
    reg  [NP*16-1:0]          mse;
    reg                       mse_valid;
    reg                       clip_over;
    reg  [NP-1:0]             agc_settled;
    reg  [NP-1:0]             tim_code_walking;
    reg  [NP*2*3-1:0]         dec_sym;
    reg  [NP*2*`ALP_EQERR_W-1:0] eq_err;
    reg                       dsk_done;
    reg                       dsk_fail_skew;
    reg                       dsk_fail_timeout;
    reg                       marker_seen;
    reg                       far_flags_valid;
    reg                       far_ready;
    reg                       far_short;
    reg                       far_eot;
    reg  [NF-1:0]             bank_valid;
    reg                       diag_done;
    reg                       scan_done;

    wire [NP-1:0]             tx_silence;
    wire [NP-1:0]             ec_adapt;
    wire [NP-1:0]             next_adapt;
    wire [NP-1:0]             ffe_adapt;
    wire [NP-1:0]             dfe_adapt;
    wire                      canc_off;
    wire [NP-1:0]             rx_far_silent;
    wire [3:0]                err_shift;
    wire                      dc_hold;
    wire                      gain_hold;
    wire [NF-1:0]             coef_clear;
    wire [NF-1:0]             bank_cleared;
    wire [3:0]                ec_mu;
    wire [3:0]                next_mu;
    wire [3:0]                ffe_mu;
    wire [3:0]                dfe_mu;
    wire [3:0]                agc_mu;
    wire [3:0]                blw_mu;
    wire [3:0]                tim_kp;
    wire [3:0]                tim_ki;
    wire                      agc_clear;
    wire                      agc_meas_echo;
    wire                      agc_meas_far;
    wire                      agc_set;
    wire                      blw_run;
    wire                      held_load;
    wire [NP-1:0]             ffe_hold;
    wire [NP-1:0]             tim_common_mask;
    wire [NP-1:0]             tim_offset_run;
    wire [NP-1:0]             tim_pair_start;
    wire [NP-1:0]             tim_pair_retry;
    wire [3:0]                tim_ko;
    wire [15:0]               acq_status;
    wire                      tim_loop_run;
    wire                      tim_loop_hold;
    wire                      tim_loop_clear;
    wire                      dsk_start;
    wire                      rx_enable;
    wire                      diag_snap_req;
    wire                      diag_busy;
    wire                      diag_ext;
    wire                      diag_result;
    wire                      tx_ext_en;
    wire [1:0]                tx_ext_pair;
    wire                      pga_manual_en;
    wire [4:0]                pga_manual;
    wire                      seq_idle;
    wire [4:0]                state;
    wire [1:0]                gear;
    wire [3:0]                reason;
    wire                      link_up;
    wire                      ev_link_up;
    wire                      ev_link_down;
    wire                      ev_restart;

    alp_seq u_seq (
        .clk              (clk),
        .rst_n            (rst_n),
        .apb_rst_n        (apb_rst_n),
        .cfg_link_en      (cfg_link_en),
        .cfg_role_master  (cfg_role_master),
        .cfg_retrain_held (cfg_retrain_held),
        .cfg_use_loaded   (cfg_use_loaded),
        .cfg_held_valid   (cfg_held_valid),
        .cfg_restart      (cfg_restart),
        .cfg_mode_100tx   (cfg_mode_100tx),
        .cfg_rx_pair      (cfg_rx_pair),
        .cfg_flag_filter  (cfg_flag_filter),
        .cfg_ready_k      (cfg_ready_k),
        .cfg_mse_windows  (cfg_mse_windows),
        .cfg_marker_quiet (cfg_marker_quiet),
        .cfg_short_shift  (cfg_short_shift),
        .cfg_t_quiet      (cfg_t_quiet),
        .cfg_t_w1         (cfg_t_w1),
        .cfg_t_w2         (cfg_t_w2),
        .cfg_t_w2sub      (cfg_t_w2sub),
        .cfg_t_w3         (cfg_t_w3),
        .cfg_t_w4         (cfg_t_w4),
        .cfg_t_ready      (cfg_t_ready),
        .cfg_gear         (cfg_gear),
        .cfg_gear_timer   (cfg_gear_timer),
        .cfg_err_shift_gear(cfg_err_shift_gear),
        .cfg_gear_manual  (cfg_gear_manual),
        .cfg_gear_force   (cfg_gear_force),
        .cfg_force_en     (cfg_force_en),
        .cfg_force_window (cfg_force_window),
        .cfg_mse_thresh   (cfg_mse_thresh),
        .cfg_diag_start   (cfg_diag_start),
        .cfg_diag_pair    (cfg_diag_pair),
        .cfg_diag_pga     (cfg_diag_pga),
        .cfg_diag_ext_en  (cfg_diag_ext_en),
        .cfg_diag_ext_pair(cfg_diag_ext_pair),
        .cfg_pga_manual_en(cfg_pga_manual_en),
        .cfg_pga_manual   (cfg_pga_manual),
        .cfg_acq_log2     (4'd4),
        .cfg_acq_zero_band(4'd3),
        .cfg_acq_retries  (4'd2),
        .cfg_acq_dd_windows(4'd4),
        .cfg_acq_check    (10'd16),
        .cfg_gear_ko      (16'h8765),
        .cfg_t_acq        (16'd180),
        .cfg_t_w2wait     (cfg_t_w2wait),
        .dec_sym          (dec_sym),
        .eq_err           (eq_err),
        .energy_det       (energy_det),
        .mse              (mse),
        .mse_valid        (mse_valid),
        .clip_over        (clip_over),
        .agc_settled      (agc_settled),
        .tim_code_walking (tim_code_walking),
        .level_far        (4'b0011),
        .dsk_done         (dsk_done),
        .dsk_fail_skew    (dsk_fail_skew),
        .dsk_fail_timeout (dsk_fail_timeout),
        .marker_seen      (marker_seen),
        .far_flags_valid  (far_flags_valid),
        .far_ready        (far_ready),
        .far_short        (far_short),
        .far_eot          (far_eot),
        .bank_valid       (bank_valid),
        .diag_done        (diag_done),
        .scan_done        (scan_done),
        .ffe_hold         (ffe_hold),
        .tim_common_mask  (tim_common_mask),
        .tim_offset_run   (tim_offset_run),
        .tim_pair_start   (tim_pair_start),
        .tim_pair_retry   (tim_pair_retry),
        .acq_status       (acq_status),
        .preset_load      (),
        .preset_far       (),
        .tx_mode          (tx_mode),
        .tx_ready_flag    (tx_ready_flag),
        .tx_short_flag    (tx_short_flag),
        .tx_eot_flag      (tx_eot_flag),
        .tx_silence       (tx_silence),
        .ec_adapt         (ec_adapt),
        .next_adapt       (next_adapt),
        .ffe_adapt        (ffe_adapt),
        .dfe_adapt        (dfe_adapt),
        .canc_off         (canc_off),
        .rx_far_silent    (rx_far_silent),
        .coef_clear       (coef_clear),
        .bank_cleared     (bank_cleared),
        .ec_mu            (ec_mu),
        .next_mu          (next_mu),
        .ffe_mu           (ffe_mu),
        .dfe_mu           (dfe_mu),
        .agc_mu           (agc_mu),
        .blw_mu           (blw_mu),
        .tim_kp           (tim_kp),
        .tim_ki           (tim_ki),
        .tim_ko           (tim_ko),
        .err_shift        (err_shift),
        .agc_clear        (agc_clear),
        .agc_meas_echo    (agc_meas_echo),
        .agc_meas_far     (agc_meas_far),
        .agc_set          (agc_set),
        .blw_run          (blw_run),
        .dc_hold          (dc_hold),
        .gain_hold        (gain_hold),
        .held_load        (held_load),
        .tim_loop_run     (tim_loop_run),
        .tim_loop_hold    (tim_loop_hold),
        .tim_loop_clear   (tim_loop_clear),
        .dsk_start        (dsk_start),
        .rx_enable        (rx_enable),
        .diag_snap_req    (diag_snap_req),
        .diag_busy        (diag_busy),
        .diag_ext         (diag_ext),
        .diag_result      (diag_result),
        .tx_ext_en        (tx_ext_en),
        .tx_ext_pair      (tx_ext_pair),
        .pga_manual_en    (pga_manual_en),
        .pga_manual       (pga_manual),
        .seq_idle         (seq_idle),
        .state            (state),
        .gear             (gear),
        .reason           (reason),
        .link_up          (link_up),
        .ev_link_up       (ev_link_up),
        .ev_link_down     (ev_link_down),
        .ev_restart       (ev_restart)
    );

    // Sequencer states and steps as the specification numbers them
    localparam [4:0] S_IDLE = 5'd0;
    localparam [4:0] S_QUIET = 5'd1;
    localparam [4:0] S_LISTEN = 5'd2;
    localparam [4:0] S_W1 = 5'd3;
    localparam [4:0] S_W2 = 5'd4;
    localparam [4:0] S_W3 = 5'd5;
    localparam [4:0] S_W4 = 5'd6;
    localparam [4:0] S_READY = 5'd7;
    localparam [4:0] S_LINK = 5'd8;
    localparam [4:0] S_DIAG = 5'd9;

    // Line: far-end signal and frame flags after the line delay
    reg [LINE_DELAY-1:0] far_on_line = '0;
    reg [LINE_DELAY-1:0] far_train_line = '0;
    reg [LINE_DELAY-1:0] far_ready_line = '0;
    reg [LINE_DELAY-1:0] far_short_line = '0;
    reg [LINE_DELAY-1:0] far_eot_line = '0;
    wire                 far_on;
    wire                 far_train;

    always @(posedge clk) begin
        far_on_line    <= {far_on_line[LINE_DELAY-2:0], line_on && (far_tx_mode != `ALP_TXM_SILENT)};
        far_train_line <= {far_train_line[LINE_DELAY-2:0], line_on && (far_tx_mode == `ALP_TXM_TRAIN)};
        far_ready_line <= {far_ready_line[LINE_DELAY-2:0], far_ready_flag};
        far_short_line <= {far_short_line[LINE_DELAY-2:0], far_short_flag};
        far_eot_line   <= {far_eot_line[LINE_DELAY-2:0], far_eot_flag};
    end

    assign far_on    = far_on_line[LINE_DELAY-1];
    assign far_train = far_train_line[LINE_DELAY-1];

    // Canceller and receiver training as the line sees them
    integer ec_clks = 0;
    integer rx_clks = 0;
    wire    ec_trained = (ec_clks >= ECHO_CLKS);
    wire    rx_trained = (rx_clks >= TRAIN_CLKS);
    wire    transmitting = (tx_mode != `ALP_TXM_SILENT);

    // Energy detect reads the slicer input, so the own echo shows only until the cancellers have trained
    wire    own_echo = transmitting && !ec_trained && !cfg_mode_100tx;

    always @(posedge clk) begin
        if (coef_clear[`ALP_FILT_EC]) begin
            ec_clks <= 0;
        end else if (ec_adapt[0] && !ec_trained) begin
            ec_clks <= ec_clks + 1;
        end
        if (coef_clear[`ALP_FILT_FFE]) begin
            rx_clks <= 0;
        end else if ((ffe_adapt[0] || ffe_adapt[cfg_rx_pair]) && far_on && !rx_trained) begin
            rx_clks <= rx_clks + 1;
        end
    end

    // Energy detect over windows with hysteresis
    integer ed_count = 0;
    reg     ed_any = 1'b0;
    reg     ed_all = 1'b1;
    reg     ed_det = 1'b0;

    always @(posedge clk) begin
        if (!rst_n) begin
            ed_count <= 0;
            ed_any   <= 1'b0;
            ed_all   <= 1'b1;
            ed_det   <= 1'b0;
        end else if (ed_count == ED_WINDOW - 1) begin
            ed_count <= 0;
            if (ed_all && (far_on || own_echo)) begin
                ed_det <= 1'b1;
            end else if (!ed_any && !(far_on || own_echo)) begin
                ed_det <= 1'b0;
            end
            ed_any <= 1'b0;
            ed_all <= 1'b1;
        end else begin
            ed_count <= ed_count + 1;
            ed_any   <= ed_any || far_on || own_echo;
            ed_all   <= ed_all && (far_on || own_echo);
        end
    end

    always @(*) begin
        energy_det = ({NP{ed_det}} | stuck_pairs) & ~dead_pairs;
    end

    // Far-end frames: a frame starts with the far end's training and is reported when it is complete
    integer far_pos = 0;
    reg     frame_ready = 1'b0;
    reg     frame_short = 1'b0;
    reg     frame_eot = 1'b0;
    wire    converged;
    wire    decoding;
    wire    decodable = rx_trained && !cfg_mode_100tx && decoding;
    integer eot_frames = 0;
    integer eot_cycle = -1;

    // A later pair's last frame ends up to the skew after pair A's. With late_marker_tick the
    // frame is reported two clocks after the next tick of the sequencer's 128-clock grid.
    integer late_count = 0;
    reg     late_marker_tick = 1'b0;
    integer grid = 0;

    always @(posedge clk) begin
        grid <= !rst_n ? 0 : (grid + 1) % `ALP_FRAME_CLKS;
    end

    always @(posedge clk) begin
        far_flags_valid <= 1'b0;
        far_eot         <= 1'b0;
        marker_seen     <= inject_marker || late_count == 1;
        late_count      <= (late_count > 0) ? late_count - 1 : 0;
        far_pos         <= far_train ? (far_pos + 1) % `ALP_FRAME_CLKS : 0;
        if (far_train && far_pos == 3) begin
            frame_ready <= far_ready_line[LINE_DELAY-1];
            frame_short <= far_short_line[LINE_DELAY-1];
            frame_eot   <= far_eot_line[LINE_DELAY-1];
        end
        if (far_train && far_pos == `ALP_FRAME_CLKS - 1 && decodable && rst_n) begin
            marker_seen <= 1'b1;
            if (!block_flags) begin
                far_flags_valid <= 1'b1;
                far_ready       <= frame_ready;
                far_short       <= frame_short;
                far_eot         <= frame_eot && !block_eot;
                if (frame_eot && late_marker_tick) begin
                    late_count <= `ALP_FRAME_CLKS - 1 - grid + 2;
                end else if (frame_eot && late_marker_clks > 0) begin
                    late_count <= late_marker_clks;
                end
            end
        end
    end

    // AGC, code walk and deskew responses
    integer settle_count = 0;
    integer walk_count [0:NP-1];
    integer dsk_frames = 0;
    reg     dsk_running = 1'b0;

    always @(posedge clk) begin
        dsk_fail_skew    <= 1'b0;
        dsk_fail_timeout <= 1'b0;
        if (!rst_n) begin
            agc_settled     <= {NP{1'b1}};
            tim_code_walking <= '0;
            dsk_done        <= 1'b0;
            dsk_running     <= 1'b0;
            settle_count    <= 0;
            for (int p = 0; p < NP; p++) walk_count[p] <= 0;
        end else begin
            if (agc_set) begin
                agc_settled  <= {NP{1'b0}};
                settle_count <= SETTLE_CLKS;
            end else if (settle_count > 1) begin
                settle_count <= settle_count - 1;
            end else if (settle_count == 1) begin
                settle_count <= 0;
                agc_settled  <= {NP{1'b1}};
            end

            // A retry walks the code 32 steps, one per clock
            for (int p = 0; p < NP; p++) begin
                if (tim_pair_retry[p]) begin
                    walk_count[p]       <= 32;
                    tim_code_walking[p] <= 1'b1;
                end else if (walk_count[p] > 1) begin
                    walk_count[p] <= walk_count[p] - 1;
                end else if (walk_count[p] == 1) begin
                    walk_count[p]       <= 0;
                    tim_code_walking[p] <= 1'b0;
                end
            end

            if (dsk_start) begin
                dsk_done    <= 1'b0;
                dsk_running <= 1'b1;
                dsk_frames  <= 0;
            end else if (dsk_running && marker_seen) begin
                if (dsk_frames + 1 >= DSK_FRAMES) begin
                    dsk_running <= 1'b0;
                    if (inject_skew && state == S_READY) begin
                        dsk_fail_skew <= 1'b1;
                    end else if (inject_dsk_timeout && state == S_READY) begin
                        dsk_fail_timeout <= 1'b1;
                    end else begin
                        dsk_done <= 1'b1;
                    end
                end
                dsk_frames <= dsk_frames + 1;
            end
        end
    end

    // MSE windows; a receiver that converges late neither decodes frames nor shows a low MSE
    integer mse_count = 0;
    integer ready_clks = 0;
    wire    mse_good;

    // Decisions of zero fit a silent far end, so the MSE is low then once the own echo is cancelled
    assign mse_good = !mse_force_bad && converged && (far_on ? rx_trained : (!transmitting || ec_trained));

    assign converged = (mse_good_delay == 0 || state == S_LINK ||
                        (state == S_READY && ready_clks >= mse_good_delay));
    assign decoding  = (state != S_READY || ready_clks >= mse_good_delay);

    always @(posedge clk) begin
        mse_valid <= 1'b0;
        ready_clks <= (state == S_READY) ? ready_clks + 1 : 0;
        mse_count <= (mse_count == MSE_PERIOD - 1) ? 0 : mse_count + 1;
        clip_over <= 1'b0;
        if (mse_count == MSE_PERIOD - 1) begin
            mse_valid <= 1'b1;
            clip_over <= inject_clip;
            if (mse_good) begin
                mse <= {NP{MSE_GOOD}};
            end else begin
                mse <= {NP{MSE_BAD}};
            end
        end
    end

    // Decisions for the acquisition check: training symbols, zero half the time, with no error while the far
    // end transmits, and zero decisions on a silent line or on a pair set to collapse
    always @(negedge clk) begin
        for (int p = 0; p < NP; p++) begin
            for (int k = 0; k < 2; k++) begin
                int d;
                d = (k == 0) ? 0 : ((cycle % 4 < 2) ? 2 : -2);
                if (!far_on || acq_collapse[p] || dead_pairs[p]) d = 0;
                dec_sym[(2*p+k)*3+:3] = 3'(d);
                eq_err[(2*p+k)*`ALP_EQERR_W+:`ALP_EQERR_W] = '0;
            end
        end
    end

    // Bank valid bits as alp_coef_ctl keeps them
    always @(posedge clk) begin
        if (!rst_n || !apb_rst_n) begin
            bank_valid <= {NF{1'b0}};
        end else begin
            bank_valid <= bank_valid | bank_cleared;
        end
    end

    // Diagnostic snapshot and scan
    integer diag_count = 0;

    always @(posedge clk) begin
        diag_done <= 1'b0;
        scan_done <= !diag_abort && diag_count == 2;
        if (diag_snap_req && !diag_never) begin
            diag_count <= 300;
        end else if (diag_count > 1) begin
            diag_count <= diag_count - 1;
        end else if (diag_count == 1) begin
            diag_count <= 0;
            diag_done  <= 1'b1;
        end
    end

    // Records for the test
    integer cycle = 0;
    integer restarts = 0;
    integer links = 0;
    integer link_downs = 0;
    integer agc_set_count = 0;
    integer agc_clear_count = 0;
    integer meas_clks = 0;
    integer acq_starts = 0;
    integer acq_retries = 0;
    integer acq_offset_clks = 0;
    integer held_loads = 0;
    integer clear_banks = 0;
    integer short_flag_clks = 0;
    integer markers_in_link = 0;
    integer w1_entries = 0;
    integer quiet_errors = 0;
    integer control_errors = 0;
    integer silent_clks = 0;
    integer quiet_clks = 0;
    integer quiet_silent_clks = 0;
    integer silent_seen;
    integer state_cycle [0:15];
    integer state_length [0:15];
    integer ready_raised = -1;
    reg [4:0] last_state = 5'd0;
    integer in_state = 0;

    initial begin
        for (int i = 0; i < 16; i++) begin
            state_cycle[i]  = 0;
            state_length[i] = 0;
        end
    end
    reg [3:0] last_reason = 4'd0;
    string  path = "";

    // Gear words make the acquisition fields differ from tracking
    wire [3:0] ec_track = cfg_gear[96 +: 4];

    reg live = 1'b0;

    always @(posedge clk) begin
        live <= rst_n;
    end

    always @(posedge clk) begin
        cycle <= cycle + 1;
    end

    always @(posedge clk) if (live && rst_n) begin
        if (ev_restart) begin
            restarts    <= restarts + 1;
            last_reason <= reason;
            $display("[%0d] %s: restart, reason %0d, from state %0d", cycle, NAME, reason, last_state);
        end
        if (ev_link_up) begin
            links <= links + 1;
            $display("[%0d] %s: link up", cycle, NAME);
        end
        if (ev_link_down) begin
            link_downs <= link_downs + 1;
        end
        if (agc_set) agc_set_count <= agc_set_count + 1;
        if (agc_clear) agc_clear_count <= agc_clear_count + 1;
        if (agc_meas_echo || agc_meas_far) meas_clks <= meas_clks + 1;
        acq_starts  <= acq_starts + $countones(tim_pair_start);
        acq_retries <= acq_retries + $countones(tim_pair_retry);
        if (tim_offset_run != 0) acq_offset_clks <= acq_offset_clks + 1;
        if (held_load) held_loads <= held_loads + 1;
        if (|bank_cleared) clear_banks <= clear_banks + $countones(bank_cleared);
        if (tx_short_flag) short_flag_clks <= short_flag_clks + 1;
        if (link_up && marker_seen) markers_in_link <= markers_in_link + 1;
        if (tx_ready_flag && ready_raised < 0) ready_raised <= cycle;

        // Quiet time before every W1 entry
        silent_clks <= (tx_mode == `ALP_TXM_SILENT) ? silent_clks + 1 : 0;
        quiet_clks  <= (state == S_QUIET) ? quiet_clks + 1 : quiet_clks;
        if (state != last_state) begin
            state_cycle[state] <= cycle;
            state_length[last_state] <= cycle - state_cycle[last_state];
            if (state == S_QUIET) begin
                quiet_clks <= 0;
            end
            if (last_state == S_QUIET) begin
                quiet_silent_clks <= silent_clks;
            end

            // A 100BASE-TX master sends while it listens, so count the silence that ended its quiet state
            if (state == S_W1) begin
                w1_entries <= w1_entries + 1;
                silent_seen = (cfg_mode_100tx && cfg_role_master) ? quiet_silent_clks : silent_clks;
                if (silent_seen < (cfg_t_quiet - 1) * 16 || quiet_clks < (cfg_t_quiet - 1) * 16) begin
                    quiet_errors <= quiet_errors + 1;
                    $display("[%0d] %s: ERROR W1 entered after %0d silent and %0d quiet clocks",
                             cycle, NAME, silent_seen, quiet_clks);
                end
            end
            path = $sformatf("%s %0d", path, state);
            $display("[%0d] %s: state %0d -> %0d", cycle, NAME, last_state, state);
        end
        last_state <= state;
        in_state   <= (state != last_state) ? 1 : in_state + 1;
    end else begin
        last_state <= state;
        in_state   <= 0;
    end

    // Own end-of-training frame: the last frame before data, whole and frame-aligned
    integer train_clks = 0;
    integer eot_clks = 0;
    integer eot_errors = 0;
    integer eot_sent = 0;
    integer link_cycle = -1;
    integer eot_before_link = 0;
    integer eot_after_link = 0;
    reg     canc_trained = 1'b0;
    integer rx_adapt_clks [0:15];
    integer canc_adapt_clks [0:15];
    integer far_silent_clks [0:15];
    integer dc_hold_clks [0:15];
    integer gain_hold_clks [0:15];
    integer gear3_w4_clks = 0;
    integer first_gear [0:15];

    initial begin
        for (int i = 0; i < 16; i++) begin
            rx_adapt_clks[i]   = 0;
            canc_adapt_clks[i] = 0;
            far_silent_clks[i] = 0;
            dc_hold_clks[i]    = 0;
            gain_hold_clks[i]  = 0;
            first_gear[i]      = -1;
        end
    end

    always @(posedge clk) if (live && rst_n) begin
        train_clks <= (tx_mode == `ALP_TXM_TRAIN) ? train_clks + 1 : 0;
        eot_clks   <= tx_eot_flag ? eot_clks + 1 : 0;
        if (tx_eot_flag && state != S_READY) begin
            eot_errors <= eot_errors + 1;
            $display("[%0d] %s: ERROR end-of-training flag in state %0d", cycle, NAME, state);
        end
        if (tx_mode == `ALP_TXM_DATA && train_clks > 0 && !cfg_force_en) begin
            eot_sent <= eot_sent + 1;
            if (train_clks % `ALP_FRAME_CLKS != 0 || eot_clks != `ALP_FRAME_CLKS) begin
                eot_errors <= eot_errors + 1;
                $display("[%0d] %s: ERROR data after %0d training clocks with %0d end-of-training clocks",
                         cycle, NAME, train_clks, eot_clks);
            end
        end
        if (ev_link_up && link_cycle < 0) link_cycle <= cycle;
        if (far_eot) begin
            eot_frames <= eot_frames + 1;
            if (eot_cycle < 0) eot_cycle <= cycle;
            if (state == S_LINK) eot_after_link <= eot_after_link + 1;
            if (state == S_READY) eot_before_link <= eot_before_link + 1;
        end
        if (state != last_state) first_gear[state] <= gear;
        if (ffe_adapt != 0) rx_adapt_clks[state] <= rx_adapt_clks[state] + 1;
        if (ec_adapt != 0) canc_adapt_clks[state] <= canc_adapt_clks[state] + 1;
        if (rx_far_silent == {NP{1'b1}}) far_silent_clks[state] <= far_silent_clks[state] + 1;
        if (dc_hold) dc_hold_clks[state] <= dc_hold_clks[state] + 1;
        if (gain_hold) gain_hold_clks[state] <= gain_hold_clks[state] + 1;
        if (state == S_W4 && gear == 2'd3 && ec_adapt != 0 && ffe_adapt != 0) gear3_w4_clks <= gear3_w4_clks + 1;
    end

    // Master W2 of a full attempt: far power measured before the equalizers start
    reg w2_measured = 1'b0;
    reg w2_set = 1'b0;

    always @(posedge clk) begin
        if (!rst_n || state != S_W2) begin
            w2_measured <= 1'b0;
            w2_set      <= 1'b0;
        end else begin
            if (agc_meas_far) w2_measured <= 1'b1;
            if (agc_set && w2_measured) w2_set <= 1'b1;
        end
    end

    // Lengths of the AGC measurements: far end in four parts, own echo in one
    integer far_runs = 0;
    integer far_run_errors = 0;
    integer echo_runs = 0;
    integer far_len = 0;
    integer echo_len = 0;
    integer echo_last_len = 0;

    always @(posedge clk) if (live && rst_n) begin
        far_len  <= agc_meas_far ? far_len + 1 : 0;
        echo_len <= agc_meas_echo ? echo_len + 1 : 0;
        if (!agc_meas_far && far_len > 0) begin
            far_runs <= far_runs + 1;
            if ((far_len + 15) / 16 != cfg_t_w2sub / 4) begin
                far_run_errors <= far_run_errors + 1;
                $display("[%0d] %s: ERROR far-end measurement of %0d clocks", cycle, NAME, far_len);
            end
        end
        if (!agc_meas_echo && echo_len > 0) begin
            echo_runs     <= echo_runs + 1;
            echo_last_len <= echo_len;
        end
    end

    // Canceller training of this attempt, as gain_hold must follow it
    always @(posedge clk) begin
        if (!rst_n || state == S_QUIET || state == S_IDLE) begin
            canc_trained <= 1'b0;
        end else if (dc_hold && ec_adapt != 0) begin
            canc_trained <= 1'b1;
        end
    end

    // The slave's common loop runs in W1 from the clock after the lead pair's start until its retry
    wire [1:0] lead_index = cfg_mode_100tx ? cfg_rx_pair : 2'd0;
    reg        lead_loop_due = 1'b0;
    integer    lead_loop_clks = 0;

    always @(posedge clk) begin
        if (!rst_n || state != S_W1 || tim_pair_retry[lead_index]) begin
            lead_loop_due <= 1'b0;
        end else if (tim_pair_start[lead_index]) begin
            lead_loop_due <= 1'b1;
        end
        if (rst_n && tim_loop_run && state == S_W1) lead_loop_clks <= lead_loop_clks + 1;
    end

    // Expected outputs per window, from the window table of the specification
    task automatic check_controls;
        reg master;
        reg exp_train;
        reg exp_data;
        reg exp_rx;
        reg exp_canc;
        reg exp_silent;
        reg canc_window;
        integer elapsed;
        begin
            elapsed     = (state != last_state) ? 0 : in_state;
            master      = cfg_role_master && !cfg_mode_100tx;
            canc_window = !cfg_mode_100tx && ((master && state == S_W3) || (!master && state == S_W2));

            // Hold the gain from the first canceller training until the attempt ends
            if (gain_hold != ((canc_trained && state != S_QUIET && state != S_IDLE) || (dc_hold && ec_adapt != 0))) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR gain_hold %0d in state %0d", cycle, NAME, gain_hold, state);
            end

            // Canceller error shift of the canceller gear; gear g has ec_mu g + 1 and shift g + 4
            if (err_shift != ec_mu + 4'd3) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR err_shift %0d with ec_mu %0d", cycle, NAME, err_shift, ec_mu);
            end

            // Never force decisions while the far-end signal is on the line
            if (rx_far_silent != 0 && far_on) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR far end on with rx_far_silent in state %0d", cycle, NAME, state);
            end

            exp_data   = (state == S_LINK);
            exp_train  = (master && (state == S_W1 || state == S_W3)) ||
                         (!master && state == S_W2 && elapsed > GAP_CLKS + 16) ||
                         state == S_W4 || state == S_READY;
            exp_canc   = (state == S_W4 || state == S_READY || state == S_LINK) ||
                         (canc_window && ec_adapt != 0);
            exp_rx     = (state == S_W4 || state == S_READY || state == S_LINK) ||
                         (!master && state == S_W3) ||
                         (master && state == S_W2 && ffe_adapt != 0) ||
                         (!master && state == S_W1 && ffe_adapt != 0);
            exp_silent = canc_window;
            if (!master && state == S_W1 && !cfg_force_en &&
                tim_loop_run != (lead_loop_due && !acq_status[13] && !(cfg_role_master && cfg_mode_100tx))) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR loop run %0d in W1, lead pair started %0d", cycle, NAME, tim_loop_run,
                         lead_loop_due);
            end
            if (cfg_mode_100tx || cfg_force_en || state == S_DIAG) begin
                return;
            end
            if (!master && state == S_W2 && elapsed > GAP_CLKS - 16 &&
                elapsed <= GAP_CLKS + 16) begin
                exp_train = (tx_mode == `ALP_TXM_TRAIN);
            end
            if ((tx_mode == `ALP_TXM_DATA) != exp_data ||
                (tx_mode == `ALP_TXM_TRAIN) != exp_train) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR tx_mode %0d in state %0d", cycle, NAME, tx_mode, state);
            end
            if ((ec_adapt != 0) != exp_canc || (next_adapt != 0) != exp_canc) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR canceller adapt %b in state %0d", cycle, NAME, ec_adapt, state);
            end
            if ((ffe_adapt != 0) != exp_rx || (dfe_adapt != 0) != exp_rx || ffe_adapt != dfe_adapt ||
                (blw_run != exp_rx && !((master && state == S_W2) || (!master && state == S_W1)))) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR receiver adapt %b in state %0d", cycle, NAME, ffe_adapt, state);
            end
            if (rx_far_silent != (exp_silent ? 4'hf : 4'h0)) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR rx_far_silent %b in state %0d", cycle, NAME, rx_far_silent, state);
            end
            if (dc_hold != (canc_window && ec_adapt != 0)) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR dc_hold %0d in state %0d", cycle, NAME, dc_hold, state);
            end
            if (master && state == S_W2 && ffe_adapt != 0 && !u_seq.held_attempt && !w2_set) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR master equalizers adapt before the PGA was set", cycle, NAME);
            end
            if (canc_window && ec_adapt != 0 && ffe_adapt != 0) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR equalizers adapt while the cancellers acquire", cycle, NAME);
            end
            if (agc_meas_echo && !((master && state == S_W1) || (!master && state == S_W2))) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR echo measurement in state %0d", cycle, NAME, state);
            end
            if (agc_meas_far && !((master && state == S_W2) || (!master && state == S_W1))) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR far measurement in state %0d", cycle, NAME, state);
            end
            if (tim_loop_hold != (!master && state == S_W2)) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR loop hold in state %0d", cycle, NAME, state);
            end
            if (tim_loop_run && (master || state == S_W2)) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR loop run in state %0d", cycle, NAME, state);
            end
            if (tim_loop_clear != (state == S_QUIET && !u_seq.held_attempt)) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR loop clear %0d in state %0d, held attempt %0d", cycle, NAME, tim_loop_clear,
                         state, u_seq.held_attempt);
            end

            // Cancellers acquire with the far end on only in W4, jointly with the equalizers
            if (ec_adapt != 0 && ec_mu != ec_track && far_on && state != S_W4) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR canceller acquisition with the far end on", cycle, NAME);
            end
            if (state == S_W4 && !cfg_gear_manual && ec_mu != ffe_mu) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR W4 gears differ, ec_mu %0d ffe_mu %0d", cycle, NAME, ec_mu, ffe_mu);
            end

            // Tracking gear in the ready state and the link
            if ((state == S_READY || state == S_LINK) && !cfg_gear_manual &&
                (ec_mu != ec_track || ffe_mu != cfg_gear[104 +: 4])) begin
                control_errors = control_errors + 1;
                $display("[%0d] %s: ERROR not in the tracking gear in state %0d", cycle, NAME, state);
            end
        end
    endtask

    always @(posedge clk) begin
        if (rst_n && live) begin
            check_controls();
        end
    end

endmodule
