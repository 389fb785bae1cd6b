// Sequencer progress harness

// Shorten the timer unit to two clocks, and the guard and the diagnostic's line refill wait to one
// unit. The RTL reads them from the shared headers, which their include guards then keep from being
// read again. A refill wait of 7 units made the PDR run vary from 7 to over 20 minutes.
`include "alp_defines.vh"
`include "alp_seq_states.vh"
`undef ALP_TIMER_UNIT_LOG2
`define ALP_TIMER_UNIT_LOG2 1
`undef ALP_SEQ_GUARD
`define ALP_SEQ_GUARD 16'd1
`undef ALP_SEQ_DIAG_FILL
`define ALP_SEQ_DIAG_FILL 16'd1

module alp_seq_formal #(
    parameter integer TIMER_MAX = 2,
    parameter integer QUIET_MAX = 7
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire                                   apb_rst_n,
    input wire                                   cfg_link_en,
    input wire                                   cfg_role_master,
    input wire                                   cfg_retrain_held,
    input wire                                   cfg_use_loaded,
    input wire                                   cfg_held_valid,
    input wire                                   cfg_restart,
    input wire                                   cfg_mode_100tx,
    input wire [                            1:0] cfg_rx_pair,
    input wire [                            3:0] cfg_flag_filter,
    input wire [                            3:0] cfg_ready_k,
    input wire [                            3:0] cfg_mse_windows,
    input wire [                            3:0] cfg_marker_quiet,
    input wire [                            2:0] cfg_short_shift,
    input wire [               `ALP_TIMER_W-1:0] cfg_t_quiet,
    input wire [               `ALP_TIMER_W-1:0] cfg_t_w1,
    input wire [               `ALP_TIMER_W-1:0] cfg_t_w2,
    input wire [               `ALP_TIMER_W-1:0] cfg_t_w2sub,
    input wire [               `ALP_TIMER_W-1:0] cfg_t_w3,
    input wire [               `ALP_TIMER_W-1:0] cfg_t_w4,
    input wire [               `ALP_TIMER_W-1:0] cfg_t_ready,
    input wire [            `ALP_GEARS*32-1:0]   cfg_gear,
    input wire [(`ALP_GEARS-1)*`ALP_TIMER_W-1:0] cfg_gear_timer,
    input wire [             `ALP_GEARS*4-1:0]   cfg_err_shift_gear,
    input wire                                   cfg_gear_manual,
    input wire [               `ALP_GEAR_W-1:0]  cfg_gear_force,
    input wire                                   cfg_force_en,
    input wire [                            2:0] cfg_force_window,
    input wire [                 `ALP_MSE_W-1:0] cfg_mse_thresh,
    input wire                                   cfg_diag_start,
    input wire [                            1:0] cfg_diag_pair,
    input wire [               `ALP_TIMER_W-1:0] cfg_t_acq,
    input wire [               `ALP_TIMER_W-1:0] cfg_t_w2wait,
    input wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]     dec_sym,
    input wire [`ALP_PAIRS*2*`ALP_EQERR_W-1:0]   eq_err,
    input wire [                 `ALP_PAIRS-1:0] energy_det,
    input wire [      `ALP_PAIRS*`ALP_MSE_W-1:0] mse,
    input wire                                   mse_valid,
    input wire                                   clip_over,
    input wire [                 `ALP_PAIRS-1:0] agc_settled,
    input wire [                 `ALP_PAIRS-1:0] tim_code_walking,
    input wire [                 `ALP_PAIRS-1:0] level_far,
    input wire                                   dsk_done,
    input wire                                   dsk_fail_skew,
    input wire                                   dsk_fail_timeout,
    input wire                                   marker_seen,
    input wire                                   far_flags_valid,
    input wire                                   far_ready,
    input wire                                   far_short,
    input wire                                   far_eot,
    input wire [               `ALP_FILTERS-1:0] bank_valid,
    input wire                                   diag_done,
    input wire                                   scan_done
);

    // Tie the acquisition check, the offset loop gains, the diagnostic's gain and the manual PGA code to
    // their register reset values. A pair's first check then comes five windows of 1,024 clocks after its
    // start, far past the longest W1 (6 clocks) and W2 (14 clocks) of these timers, so the acquisition
    // budget and the master's wait end those windows here, never a check.
    localparam [3:0] ACQ_WINDOW = 4'd10;
    localparam [3:0] ACQ_ZERO_BAND = 4'd3;
    localparam [3:0] ACQ_RETRIES = 4'd3;
    localparam [3:0] ACQ_DD_WINDOWS = 4'd5;
    localparam [`ALP_ACQ_THRESH_W-1:0] ACQ_CHECK = 10'd26;
    localparam [`ALP_GEARS*`ALP_MU_W-1:0] GEAR_KO = 16'h9876;
    localparam [`ALP_PGA_W-1:0] DIAG_PGA = 5'd0;
    localparam [`ALP_PGA_W-1:0] PGA_MANUAL = 5'd16;

    wire [4:0] state;

    alp_seq u_seq (
        .clk               (clk),
        .rst_n             (rst_n),
        .apb_rst_n         (apb_rst_n),
        .cfg_link_en       (cfg_link_en),
        .cfg_role_master   (cfg_role_master),
        .cfg_retrain_held  (cfg_retrain_held),
        .cfg_use_loaded    (cfg_use_loaded),
        .cfg_held_valid    (cfg_held_valid),
        .cfg_restart       (cfg_restart),
        .cfg_mode_100tx    (cfg_mode_100tx),
        .cfg_rx_pair       (cfg_rx_pair),
        .cfg_flag_filter   (cfg_flag_filter),
        .cfg_ready_k       (cfg_ready_k),
        .cfg_mse_windows   (cfg_mse_windows),
        .cfg_marker_quiet  (cfg_marker_quiet),
        .cfg_short_shift   (cfg_short_shift),
        .cfg_t_quiet       (cfg_t_quiet),
        .cfg_t_w1          (cfg_t_w1),
        .cfg_t_w2          (cfg_t_w2),
        .cfg_t_w2sub       (cfg_t_w2sub),
        .cfg_t_w3          (cfg_t_w3),
        .cfg_t_w4          (cfg_t_w4),
        .cfg_t_ready       (cfg_t_ready),
        .cfg_gear          (cfg_gear),
        .cfg_gear_timer    (cfg_gear_timer),
        .cfg_err_shift_gear(cfg_err_shift_gear),
        .cfg_gear_manual   (cfg_gear_manual),
        .cfg_gear_force    (cfg_gear_force),
        .cfg_force_en      (cfg_force_en),
        .cfg_force_window  (cfg_force_window),
        .cfg_mse_thresh    (cfg_mse_thresh),
        .cfg_diag_start    (cfg_diag_start),
        .cfg_diag_pair     (cfg_diag_pair),
        .cfg_diag_pga      (DIAG_PGA),
        .cfg_diag_ext_en   (1'b0),
        .cfg_diag_ext_pair (2'd0),
        .cfg_pga_manual_en (1'b0),
        .cfg_pga_manual    (PGA_MANUAL),
        .cfg_acq_log2      (ACQ_WINDOW),
        .cfg_acq_zero_band (ACQ_ZERO_BAND),
        .cfg_acq_retries   (ACQ_RETRIES),
        .cfg_acq_dd_windows(ACQ_DD_WINDOWS),
        .cfg_acq_check     (ACQ_CHECK),
        .cfg_gear_ko       (GEAR_KO),
        .cfg_t_acq         (cfg_t_acq),
        .cfg_t_w2wait      (cfg_t_w2wait),
        .dec_sym           (dec_sym),
        .eq_err            (eq_err),
        .energy_det        (energy_det),
        .mse               (mse),
        .mse_valid         (mse_valid),
        .clip_over         (clip_over),
        .agc_settled       (agc_settled),
        .tim_code_walking  (tim_code_walking),
        .level_far         (level_far),
        .dsk_done          (dsk_done),
        .dsk_fail_skew     (dsk_fail_skew),
        .dsk_fail_timeout  (dsk_fail_timeout),
        .marker_seen       (marker_seen),
        .far_flags_valid   (far_flags_valid),
        .far_ready         (far_ready),
        .far_short         (far_short),
        .far_eot           (far_eot),
        .bank_valid        (bank_valid),
        .diag_done         (diag_done),
        .scan_done         (scan_done),
        .ffe_hold          (),
        .acq_status        (),
        .preset_load       (),
        .preset_far        (),
        .tx_mode           (),
        .tx_ready_flag     (),
        .tx_short_flag     (),
        .tx_eot_flag       (),
        .tx_silence        (),
        .ec_adapt          (),
        .next_adapt        (),
        .ffe_adapt         (),
        .dfe_adapt         (),
        .canc_off          (),
        .rx_far_silent     (),
        .coef_clear        (),
        .bank_cleared      (),
        .ec_mu             (),
        .next_mu           (),
        .ffe_mu            (),
        .dfe_mu            (),
        .agc_mu            (),
        .blw_mu            (),
        .tim_kp            (),
        .tim_ki            (),
        .err_shift         (),
        .agc_clear         (),
        .agc_meas_echo     (),
        .agc_meas_far      (),
        .agc_set           (),
        .blw_run           (),
        .dc_hold           (),
        .gain_hold         (),
        .held_load         (),
        .tim_pair_start    (),
        .tim_pair_retry    (),
        .tim_common_mask   (),
        .tim_offset_run    (),
        .tim_ko            (),
        .tim_loop_run      (),
        .tim_loop_hold     (),
        .tim_loop_clear    (),
        .dsk_start         (),
        .rx_enable         (),
        .diag_snap_req     (),
        .diag_busy         (),
        .diag_ext          (),
        .diag_result       (),
        .tx_ext_en         (),
        .tx_ext_pair       (),
        .pga_manual_en     (),
        .pga_manual        (),
        .seq_idle          (),
        .state             (state),
        .gear              (),
        .reason            (),
        .link_up           (),
        .ev_link_up        (),
        .ev_link_down      (),
        .ev_restart        ()
    );

    reg       started_reg = 1'b0;
    reg       master_reg;
    reg       mode_reg;
    reg [1:0] rx_pair_reg;
    reg [9*`ALP_TIMER_W-1:0] timers_reg;
    wire [9*`ALP_TIMER_W-1:0] timers;

    assign timers = {cfg_t_quiet, cfg_t_w1, cfg_t_w2, cfg_t_w2sub, cfg_t_w3, cfg_t_w4, cfg_t_ready, cfg_t_acq,
                     cfg_t_w2wait};

    // Start in reset, hold the role, the mode and the timers, and keep every timer at a small value.
    // The quiet time may outlast the bank clear, so that a quiet state cut short shows.
    always @(*) begin
        if (!started_reg) begin
            assume (!rst_n);
        end else begin
            assume (cfg_role_master == master_reg && cfg_mode_100tx == mode_reg && cfg_rx_pair == rx_pair_reg &&
                    timers == timers_reg);
        end
        assume (cfg_t_quiet <= QUIET_MAX && cfg_t_w1 <= TIMER_MAX && cfg_t_w2 <= TIMER_MAX &&
                cfg_t_w2sub <= TIMER_MAX && cfg_t_w3 <= TIMER_MAX && cfg_t_w4 <= TIMER_MAX &&
                cfg_t_ready <= TIMER_MAX && cfg_t_acq <= TIMER_MAX && cfg_t_w2wait <= TIMER_MAX);
    end

    always @(posedge clk) begin
        started_reg <= 1'b1;
        master_reg  <= cfg_role_master;
        mode_reg    <= cfg_mode_100tx;
        rx_pair_reg <= cfg_rx_pair;
        timers_reg  <= timers;
    end
endmodule
