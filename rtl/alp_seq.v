// Startup sequencer

`include "alp_defines.vh"
`include "alp_seq_states.vh"

module alp_seq #(
    parameter integer BUILD_T = 0
) (
    input  wire                                          clk,
    input  wire                                          rst_n,
    input  wire                                          apb_rst_n,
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
    input  wire [`ALP_GEARS*4-1:0]                       cfg_err_shift_gear,
    input  wire                                          cfg_gear_manual,
    input  wire [`ALP_GEAR_W-1:0]                        cfg_gear_force,
    input  wire                                          cfg_force_en,
    input  wire [2:0]                                    cfg_force_window,
    input  wire [`ALP_MSE_W-1:0]                         cfg_mse_thresh,
    input  wire                                          cfg_diag_start,
    input  wire [1:0]                                    cfg_diag_pair,
    input  wire [`ALP_PGA_W-1:0]                         cfg_diag_pga,
    input  wire                                          cfg_diag_ext_en,
    input  wire [1:0]                                    cfg_diag_ext_pair,
    input  wire                                          cfg_pga_manual_en,
    input  wire [`ALP_PGA_W-1:0]                         cfg_pga_manual,
    input  wire [3:0]                                    cfg_acq_log2,
    input  wire [3:0]                                    cfg_acq_zero_band,
    input  wire [3:0]                                    cfg_acq_retries,
    input  wire [3:0]                                    cfg_acq_dd_windows,
    input  wire [`ALP_ACQ_THRESH_W-1:0]                  cfg_acq_check,
    input  wire [`ALP_GEARS*`ALP_MU_W-1:0]               cfg_gear_ko,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_acq,
    input  wire [`ALP_TIMER_W-1:0]                       cfg_t_w2wait,
    input  wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]            dec_sym,
    input  wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0]          eq_err,
    input  wire [`ALP_PAIRS-1:0]                         energy_det,
    input  wire [`ALP_PAIRS*`ALP_MSE_W-1:0]              mse,
    input  wire                                          mse_valid,
    input  wire                                          clip_over,
    input  wire [`ALP_PAIRS-1:0]                         agc_settled,
    input  wire [`ALP_PAIRS-1:0]                         tim_code_walking,
    input  wire [`ALP_PAIRS-1:0]                         level_far,
    input  wire                                          dsk_done,
    input  wire                                          dsk_fail_skew,
    input  wire                                          dsk_fail_timeout,
    input  wire                                          marker_seen,
    input  wire                                          far_flags_valid,
    input  wire                                          far_ready,
    input  wire                                          far_short,
    input  wire                                          far_eot,
    input  wire [`ALP_FILTERS-1:0]                       bank_valid,
    input  wire                                          diag_done,
    input  wire                                          scan_done,
    output wire [`ALP_PAIRS-1:0]                         ffe_hold,
    output wire [`ALP_PAIRS-1:0]                         tim_common_mask,
    output wire [`ALP_PAIRS-1:0]                         tim_offset_run,
    output wire [`ALP_PAIRS-1:0]                         tim_pair_start,
    output wire [`ALP_PAIRS-1:0]                         tim_pair_retry,
    output wire [15:0]                                   acq_status,
    output wire [`ALP_PAIRS-1:0]                         preset_load,
    output wire [`ALP_PAIRS-1:0]                         preset_far,
    output wire [1:0]                                    tx_mode,
    output wire                                          tx_ready_flag,
    output wire                                          tx_short_flag,
    output wire                                          tx_eot_flag,
    output wire [`ALP_PAIRS-1:0]                         tx_silence,
    output wire [`ALP_PAIRS-1:0]                         ec_adapt,
    output wire [`ALP_PAIRS-1:0]                         next_adapt,
    output wire [`ALP_PAIRS-1:0]                         ffe_adapt,
    output wire [`ALP_PAIRS-1:0]                         dfe_adapt,
    output wire                                          canc_off,
    output wire [`ALP_PAIRS-1:0]                         rx_far_silent,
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
    output wire [`ALP_MU_W-1:0]                          tim_ko,
    output wire [3:0]                                    err_shift,
    output wire                                          agc_clear,
    output wire                                          agc_meas_echo,
    output wire                                          agc_meas_far,
    output wire                                          agc_set,
    output wire                                          blw_run,
    output wire                                          dc_hold,
    output wire                                          gain_hold,
    output wire                                          held_load,
    output wire                                          tim_loop_run,
    output wire                                          tim_loop_hold,
    output wire                                          tim_loop_clear,
    output wire                                          dsk_start,
    output wire                                          rx_enable,
    output wire                                          diag_snap_req,
    output wire                                          diag_busy,
    output wire                                          diag_ext,
    output wire                                          diag_result,
    output wire                                          tx_ext_en,
    output wire [1:0]                                    tx_ext_pair,
    output wire                                          pga_manual_en,
    output wire [`ALP_PGA_W-1:0]                         pga_manual,
    output wire                                          seq_idle,
    output wire [4:0]                                    state,
    output wire [`ALP_GEAR_W-1:0]                        gear,
    output wire [`ALP_RSN_W-1:0]                         reason,
    output wire                                          link_up,
    output wire                                          ev_link_up,
    output wire                                          ev_link_down,
    output wire                                          ev_restart
);

    // Links between the parts
    wire                  master_path;
    wire                  diag_gain;
    wire [`ALP_PGA_W-1:0] diag_pga;
    wire [`ALP_PAIRS-1:0] used_pairs;
    wire [4:0]            state_reg;
    wire [4:0]            state_next;
    wire [2:0]            step;
    wire                  window_enter;
    wire                  step_enter;
    wire                  enter_quiet;
    wire                  enter_link;
    wire                  held_attempt;
    wire                  short_mode;
    wire                  gears_run;
    wire                  canc_train;
    wire                  frame_tick;
    wire                  win_expired;
    wire                  win_started;
    wire                  step_expired;
    wire                  w3_wait_over;
    wire                  clear_done;
    wire                  clear_keep;
    wire [3:0]            clear_count;
    wire [`ALP_FILTERS-1:0] clear_banks;
    wire [`ALP_FILTERS-1:0] clear_need;
    wire [`ALP_FILTERS-1:0] handed_banks;
    wire                  canc_clear_soon;
    wire [`ALP_GEAR_W-1:0] gear_count;
    wire                  flag_seen;
    wire                  ready_done;
    wire                  armed;
    wire                  mse_lost;
    wire                  clip_lost;
    wire                  marker_lost;
    wire                  tx_train;
    wire                  gears_step;
    wire                  acq_over;
    wire                  acq_run;
    wire                  acq_freeze;
    wire                  acq_done;
    wire                  acq_failed;
    wire [`ALP_PAIRS-1:0] acq_adapt;
    wire [`ALP_PAIRS-1:0] acq_clear;
    wire [`ALP_PAIRS-1:0] acq_canc_clear;
    wire [`ALP_PAIRS-1:0] acq_cursor_hold;
    wire [`ALP_PAIRS-1:0] acq_offset_run;
    wire [`ALP_PAIRS-1:0] acq_common_mask;
    wire [`ALP_PAIRS-1:0] unused_acq_offset_run;
    wire [`ALP_PAIRS-1:0] unused_acq_common_mask;
    wire                  acq_lead_live;
    wire [`ALP_PAIRS-1:0] acq_active;
    wire [`ALP_PAIRS-1:0] acq_passed;
    wire [`ALP_PAIRS-1:0] acq_clear_fresh;
    wire                  acq_clear_hold;
    wire [3:0]            acq_retries;
    wire [`ALP_PAIRS-1:0] out_ffe_adapt;
    wire [`ALP_PAIRS-1:0] out_dfe_adapt;
    wire [`ALP_FILTERS-1:0] out_coef_clear;
    wire [1:0]            out_tx_mode;
    wire                  fx_early_data;
    wire                  config_change;

    assign tx_train = (out_tx_mode == `ALP_TXM_TRAIN);

    // Window state machine
    alp_seq_fsm u_fsm (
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
        .cfg_force_en     (cfg_force_en),
        .cfg_force_window (cfg_force_window),
        .cfg_diag_start   (cfg_diag_start),
        .cfg_diag_pga     (cfg_diag_pga),
        .energy_det       (energy_det),
        .agc_settled      (agc_settled),
        .dsk_fail_skew    (dsk_fail_skew),
        .dsk_fail_timeout (dsk_fail_timeout),
        .far_flags_valid  (far_flags_valid),
        .diag_done        (diag_done),
        .scan_done        (scan_done),
        .win_expired      (win_expired),
        .step_expired     (step_expired),
        .w3_wait_over     (w3_wait_over),
        .clear_done       (clear_done),
        .flag_seen        (flag_seen),
        .ready_done       (ready_done),
        .armed            (armed),
        .mse_lost         (mse_lost),
        .clip_lost        (clip_lost),
        .marker_lost      (marker_lost),
        .canc_train       (canc_train),
        .acq_over         (acq_over),
        .acq_done         (acq_done),
        .acq_failed       (acq_failed),
        .acq_clear_hold   (acq_clear_hold),
        .config_change    (config_change),
        .master_path      (master_path),
        .used_pairs       (used_pairs),
        .state            (state_reg),
        .state_next_out   (state_next),
        .step             (step),
        .window_enter_out (window_enter),
        .step_enter_out   (step_enter),
        .enter_quiet      (enter_quiet),
        .enter_link       (enter_link),
        .held_attempt     (held_attempt),
        .short_mode       (short_mode),
        .gain_hold        (gain_hold),
        .agc_clear        (agc_clear),
        .agc_set          (agc_set),
        .held_load        (held_load),
        .dsk_start        (dsk_start),
        .diag_snap_req    (diag_snap_req),
        .diag_ext         (diag_ext),
        .diag_result      (diag_result),
        .diag_gain        (diag_gain),
        .diag_pga         (diag_pga),
        .acq_run          (acq_run),
        .acq_freeze       (acq_freeze),
        .reason           (reason),
        .ev_link_up       (ev_link_up),
        .ev_link_down     (ev_link_down),
        .ev_restart       (ev_restart)
    );

    // Timers and gears
    alp_seq_timer u_timer (
        .clk            (clk),
        .rst_n          (rst_n),
        .master_path    (master_path),
        .cfg_mode_100tx (cfg_mode_100tx),
        .cfg_short_shift(cfg_short_shift),
        .cfg_t_quiet    (cfg_t_quiet),
        .cfg_t_w1       (cfg_t_w1),
        .cfg_t_w2       (cfg_t_w2),
        .cfg_t_w2sub    (cfg_t_w2sub),
        .cfg_t_w3       (cfg_t_w3),
        .cfg_t_w4       (cfg_t_w4),
        .cfg_t_ready    (cfg_t_ready),
        .cfg_t_acq      (cfg_t_acq),
        .cfg_t_w2wait   (cfg_t_w2wait),
        .cfg_gear_timer (cfg_gear_timer),
        .state          (state_reg),
        .state_next     (state_next),
        .step           (step),
        .window_enter   (window_enter),
        .step_enter     (step_enter),
        .short_mode     (short_mode),
        .gears_run      (gears_step),
        .cfg_link_en    (cfg_link_en),
        .clear_keep     (clear_keep),
        .clear_need     (clear_need),
        .handed_banks   (handed_banks),
        .frame_tick     (frame_tick),
        .win_expired    (win_expired),
        .win_started    (win_started),
        .acq_over       (acq_over),
        .step_expired   (step_expired),
        .w3_wait_over   (w3_wait_over),
        .clear_done     (clear_done),
        .clear_count    (clear_count),
        .clear_banks    (clear_banks),
        .canc_clear_soon(canc_clear_soon),
        .gear_count     (gear_count)
    );

    // Flag handshake and link monitor
    alp_seq_link u_link (
        .clk             (clk),
        .rst_n           (rst_n),
        .cfg_mode_100tx  (cfg_mode_100tx),
        .cfg_flag_filter (cfg_flag_filter),
        .cfg_ready_k     (cfg_ready_k),
        .cfg_mse_windows (cfg_mse_windows),
        .cfg_marker_quiet(cfg_marker_quiet),
        .cfg_mse_thresh  (cfg_mse_thresh),
        .used_pairs      (used_pairs),
        .state           (state_reg),
        .window_enter    (window_enter),
        .enter_quiet     (enter_quiet),
        .enter_link      (enter_link),
        .tx_train        (tx_train),
        .frame_tick      (frame_tick),
        .win_started     (win_started),
        .mse             (mse),
        .mse_valid       (mse_valid),
        .dsk_done        (dsk_done),
        .marker_seen     (marker_seen),
        .far_flags_valid (far_flags_valid),
        .far_ready       (far_ready),
        .far_short       (far_short),
        .far_eot         (far_eot),
        .clip_over       (clip_over),
        .flag_seen       (flag_seen),
        .own_ready       (tx_ready_flag),
        .eot_flag        (tx_eot_flag),
        .ready_done      (ready_done),
        .armed           (armed),
        .mse_lost        (mse_lost),
        .clip_lost       (clip_lost),
        .marker_lost     (marker_lost)
    );

    // Window outputs
    alp_seq_out u_out (
        .cfg_role_master   (cfg_role_master),
        .cfg_mode_100tx    (cfg_mode_100tx),
        .cfg_rx_pair       (cfg_rx_pair),
        .cfg_diag_pair     (cfg_diag_pair),
        .diag_ext          (diag_ext),
        .cfg_gear          (cfg_gear),
        .cfg_gear_ko       (cfg_gear_ko),
        .cfg_err_shift_gear(cfg_err_shift_gear),
        .cfg_gear_manual   (cfg_gear_manual),
        .cfg_gear_force    (cfg_gear_force),
        .bank_valid        (bank_valid),
        .state             (state_reg),
        .step              (step),
        .gear_count        (gear_count),
        .held_attempt      (held_attempt),
        .short_mode        (short_mode),
        .clear_count       (clear_count),
        .clear_banks       (clear_banks),
        .canc_clear_soon   (canc_clear_soon),
        .acq_lead_live     (acq_lead_live),
        .gears_run         (gears_run),
        .canc_train        (canc_train),
        .tx_mode           (out_tx_mode),
        .tx_short_flag     (tx_short_flag),
        .tx_silence        (tx_silence),
        .ec_adapt          (ec_adapt),
        .next_adapt        (next_adapt),
        .ffe_adapt         (out_ffe_adapt),
        .dfe_adapt         (out_dfe_adapt),
        .canc_off          (canc_off),
        .clear_need        (clear_need),
        .coef_clear        (out_coef_clear),
        .bank_cleared      (bank_cleared),
        .ec_mu             (ec_mu),
        .next_mu           (next_mu),
        .ffe_mu            (ffe_mu),
        .dfe_mu            (dfe_mu),
        .agc_mu            (agc_mu),
        .blw_mu            (blw_mu),
        .tim_kp            (tim_kp),
        .tim_ki            (tim_ki),
        .tim_ko            (tim_ko),
        .err_shift         (err_shift),
        .rx_far_silent     (rx_far_silent),
        .dc_hold           (dc_hold),
        .agc_meas_echo     (agc_meas_echo),
        .agc_meas_far      (agc_meas_far),
        .blw_run           (blw_run),
        .tim_loop_run      (tim_loop_run),
        .tim_loop_hold     (tim_loop_hold),
        .tim_loop_clear    (tim_loop_clear),
        .gear              (gear)
    );

    // Equalizer acquisition and check
    reg                   acq_keep_reg;
    reg                   acq_master_reg;
    reg                   acq_mode_100tx_reg;
    reg  [1:0]            acq_rx_pair_reg;
    wire                  acq_master;
    wire                  acq_mode_100tx;
    wire [1:0]            acq_rx_pair;
    wire [`ALP_PAIRS-1:0] acq_rx_onehot;
    wire [`ALP_PAIRS-1:0] acq_used_pairs;
    wire [`ALP_PAIRS-1:0] lead_pair;
    wire                  acq_running;
    wire                  acq_fresh;

    // Keep the role, mode and receive pair of the run's first clock while the run goes on
    assign acq_master     = acq_keep_reg ? acq_master_reg : cfg_role_master;
    assign acq_mode_100tx = acq_keep_reg ? acq_mode_100tx_reg : cfg_mode_100tx;
    assign acq_rx_pair    = acq_keep_reg ? acq_rx_pair_reg : cfg_rx_pair;
    assign acq_rx_onehot  = 4'b0001 << acq_rx_pair;
    assign acq_used_pairs = acq_mode_100tx ? acq_rx_onehot : {`ALP_PAIRS{1'b1}};
    assign lead_pair      = acq_mode_100tx ? acq_rx_onehot : 4'b0001;

    // Run a clear in its first three clocks to its fourth while the window and step stay, also when a
    // new role or mode moves the run step, and hold off idle until then
    assign acq_fresh      = acq_clear_fresh != {`ALP_PAIRS{1'b0}};
    assign acq_running    = acq_run || (acq_keep_reg && acq_fresh);
    assign acq_clear_hold = acq_running && acq_fresh;

    always @(posedge clk) begin
        if (!rst_n) begin
            acq_keep_reg       <= 1'b0;
            acq_master_reg     <= 1'b0;
            acq_mode_100tx_reg <= 1'b0;
            acq_rx_pair_reg    <= 2'd0;
        end else begin
            acq_keep_reg       <= acq_running && !window_enter && !step_enter;
            acq_master_reg     <= acq_master;
            acq_mode_100tx_reg <= acq_mode_100tx;
            acq_rx_pair_reg    <= acq_rx_pair;
        end
    end

    // Let a restart in the quiet state of a cleared attempt keep the running clear, which already takes every
    // bank of the mode. Any other restart there starts the clear of the next attempt.
    assign clear_keep = (state_reg == `ALP_SEQ_QUIET) && !held_attempt && !clear_done;

    // Find a change of role, mode or receive pair. The acquisition's copies follow the registers one clock
    // behind outside its run and keep the run's first values inside it, so any difference is a change.
    assign config_change = (cfg_role_master != acq_master_reg) || (cfg_mode_100tx != acq_mode_100tx_reg) ||
                           (cfg_rx_pair != acq_rx_pair_reg);

    alp_seq_acq #(
        .BUILD_T(BUILD_T)
    ) u_acq (
        .clk                (clk),
        .rst_n              (rst_n),
        .cfg_check_log2     (cfg_acq_log2),
        .cfg_zero_band      (cfg_acq_zero_band),
        .cfg_retries        (cfg_acq_retries),
        .cfg_dd_windows     (cfg_acq_dd_windows),
        .cfg_check_thresh   (cfg_acq_check),
        .zero_upper         (acq_mode_100tx),
        .used_pairs         (acq_used_pairs),
        .lead_pair          (lead_pair),
        .run                (acq_running),
        .all_pairs          (acq_master),
        .held               (held_attempt),
        .freeze             (acq_freeze),
        .code_walking       (tim_code_walking),
        .level_far          (level_far),
        .dec_sym            (dec_sym),
        .eq_err             (eq_err),
        .pair_adapt         (acq_adapt),
        .pair_clear         (acq_clear),
        .canc_clear         (acq_canc_clear),
        .cursor_hold        (acq_cursor_hold),
        .pair_start         (tim_pair_start),
        .pair_retry         (tim_pair_retry),
        .offset_run         (unused_acq_offset_run),
        .common_mask        (unused_acq_common_mask),
        .offset_run_ungated (acq_offset_run),
        .common_mask_ungated(acq_common_mask),
        .lead_live          (acq_lead_live),
        .active             (acq_active),
        .passed             (acq_passed),
        .clear_fresh        (acq_clear_fresh),
        .preset_far         (preset_far),
        .done               (acq_done),
        .failed             (acq_failed),
        .retries            (acq_retries)
    );

    // Send PCS data ahead of the link in 100BASE-TX mode. The master sends from the end of its quiet time,
    // so that a build T slave has a signal to acquire on, and the slave sends once its receive pair has
    // passed, so that the master hears a far end whose clock already follows its own.
    assign fx_early_data = cfg_mode_100tx &&
                           ((cfg_role_master && (state_reg == `ALP_SEQ_LISTEN || state_reg == `ALP_SEQ_W1)) ||
                            (state_reg == `ALP_SEQ_W1 && acq_done));
    assign tx_mode       = fx_early_data ? `ALP_TXM_DATA : out_tx_mode;

    // Keep the first gear until every pair has passed its check
    assign gears_step = gears_run && !(acq_run && !acq_done);

    // Hand the equalizers of each pair to the acquisition while it runs
    wire [`ALP_FILTERS-1:0] acq_clear_banks;
    wire [3*`ALP_PAIRS-1:0] acq_next_clear;
    wire [`ALP_PAIRS-1:0]   handed_pairs;
    wire [`ALP_PAIRS-1:0]   handed_canc;
    wire [3*`ALP_PAIRS-1:0] handed_next;

    // Hand the banks of an acquisition clear in its first three clocks to the clear of the quiet state that a
    // restart enters, also in a held attempt
    assign handed_pairs = acq_clear & acq_clear_fresh;
    assign handed_canc  = acq_canc_clear & acq_clear_fresh;

    genvar p;
    generate
        for (p = 0; p < `ALP_PAIRS; p = p + 1) begin : g_next_clear
            assign acq_next_clear[3*p+:3] = {3{acq_canc_clear[p]}};
            assign handed_next[3*p+:3]    = {3{handed_canc[p]}};
        end
    endgenerate

    assign acq_clear_banks = {acq_clear, acq_clear, acq_next_clear, acq_canc_clear};
    assign handed_banks    = {handed_pairs, handed_pairs, handed_next, handed_canc};
    assign ffe_adapt       = acq_run ? acq_adapt : out_ffe_adapt;
    assign dfe_adapt       = acq_run ? acq_adapt : out_dfe_adapt;
    assign coef_clear      = out_coef_clear | acq_clear_banks;
    assign ffe_hold        = acq_run ? acq_cursor_hold : {`ALP_PAIRS{1'b0}};
    assign preset_load     = acq_mode_100tx ? {`ALP_PAIRS{1'b0}} : acq_clear;

    // Sum every pair in the common loop outside the acquisition
    assign tim_common_mask = acq_run ? acq_common_mask : used_pairs;
    assign tim_offset_run  = acq_run ? acq_offset_run : {`ALP_PAIRS{1'b0}};

    assign acq_status = {2'b00, acq_failed, acq_done, acq_retries, acq_active, acq_passed};

    // Status
    assign diag_busy = (state_reg == `ALP_SEQ_DIAG);

    // Cable diagnostic at its own PGA code, and the second pass on the extended line of its pair.
    // Back in idle, a manual code set by software replaces the diagnostic's code at once.
    assign pga_manual_en = cfg_pga_manual_en || diag_gain;
    assign pga_manual    = (diag_gain && (diag_busy || !cfg_pga_manual_en)) ? diag_pga : cfg_pga_manual;
    assign tx_ext_en     = diag_busy ? diag_ext : cfg_diag_ext_en;
    assign tx_ext_pair   = diag_busy ? cfg_diag_pair : cfg_diag_ext_pair;
    assign rx_enable = (state_reg == `ALP_SEQ_LINK);
    assign seq_idle  = (state_reg == `ALP_SEQ_IDLE) && !cfg_link_en;
    assign state     = state_reg;
    assign link_up   = (state_reg == `ALP_SEQ_LINK);

endmodule
