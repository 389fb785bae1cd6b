// Alphard-PHY receive DSP top level

`include "alp_defines.vh"

module alp_top #(
    parameter integer BUILD_T = `ALP_BUILD_T_DEFAULT
) (
    input  wire                                         clk,
    input  wire                                         core_rst_n,
    input  wire                                         apb_rst_n,

    // Analog front end, per pair
    input  wire [`ALP_PAIRS*2*`ALP_ADC_W-1:0]           afe_adc_sample,
    output wire [`ALP_PAIRS*2*`ALP_DAC_W-1:0]           afe_dac_code,
    output wire [`ALP_PAIRS*`ALP_PGA_W-1:0]             afe_pga_code,
    output wire [`ALP_PAIRS*`ALP_PHASE_W-1:0]           afe_phase_code,

    // PCS transmit symbols
    input  wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]           s_pcs_tx_symbol,
    input  wire                                         s_pcs_tx_valid,
    output wire                                         s_pcs_tx_ready,

    // PCS receive symbols
    output wire [`ALP_PAIRS*2*`ALP_SYM_W-1:0]           m_pcs_rx_symbol,
    output wire [`ALP_PAIRS*2*`ALP_SOFT_W-1:0]          m_pcs_rx_soft,
    output wire                                         m_pcs_rx_valid,
    output wire                                         link_up,

    // APB slave
    input  wire [11:0]                                  s_apb_paddr,
    input  wire                                         s_apb_psel,
    input  wire                                         s_apb_penable,
    input  wire                                         s_apb_pwrite,
    input  wire [31:0]                                  s_apb_pwdata,
    output wire [31:0]                                  s_apb_prdata,
    output wire                                         s_apb_pready,
    output wire                                         s_apb_pslverr,

    output wire                                         irq
);

    localparam integer NP = `ALP_PAIRS;
    localparam integer LW = `ALP_LINE_W;
    localparam integer XW = `ALP_XFER_W;
    localparam [`ALP_FINE_W-1:0] FINE_ONE = 1 << `ALP_FINE_FRAC;

    // Register configuration
    wire                              cfg_link_en;
    wire                              cfg_role_master;
    wire                              cfg_retrain_held;
    wire                              cfg_use_loaded;
    wire                              cfg_restart;
    wire                              cfg_mode_100tx;
    wire [1:0]                        cfg_rx_pair;
    wire                              cfg_loopback;
    wire [1:0]                        cfg_pattern_sel;
    wire [23:0]                       cfg_fixed_pattern;
    wire [NP-1:0]                     cfg_silence;
    wire [31:0]                       cfg_shape_taps;
    wire [`ALP_BULK_W-1:0]            cfg_bulk_delay;
    wire                              cfg_diag_ext_en;
    wire [1:0]                        cfg_diag_ext_pair;
    wire [3:0]                        cfg_flag_filter;
    wire [3:0]                        cfg_ready_k;
    wire [3:0]                        cfg_mse_windows;
    wire [3:0]                        cfg_marker_quiet;
    wire [2:0]                        cfg_short_shift;
    wire [`ALP_TIMER_W-1:0]           cfg_t_quiet;
    wire [`ALP_TIMER_W-1:0]           cfg_t_w1;
    wire [`ALP_TIMER_W-1:0]           cfg_t_w2;
    wire [`ALP_TIMER_W-1:0]           cfg_t_w2sub;
    wire [`ALP_TIMER_W-1:0]           cfg_t_w3;
    wire [`ALP_TIMER_W-1:0]           cfg_t_w4;
    wire [`ALP_TIMER_W-1:0]           cfg_t_ready;
    wire [`ALP_GEARS*32-1:0]          cfg_gear;
    wire [(`ALP_GEARS-1)*`ALP_TIMER_W-1:0] cfg_gear_timer;
    wire                              cfg_gear_manual;
    wire [`ALP_GEAR_W-1:0]            cfg_gear_force;
    wire                              cfg_force_en;
    wire [2:0]                        cfg_force_window;
    wire [`ALP_GEARS*4-1:0]           cfg_err_shift_gear;
    wire [`ALP_FINE_W-1:0]            cfg_fine_init;
    wire [15:0]                       cfg_clip_thresh;
    wire [15:0]                       cfg_ed_hi;
    wire [15:0]                       cfg_ed_lo;
    wire [`ALP_MSE_W-1:0]             cfg_mse_thresh;
    wire [`ALP_SNR_W-1:0]             cfg_snr_req;
    wire [15:0]                       cfg_agc_target;
    wire                              cfg_pga_manual_en;
    wire [`ALP_PGA_W-1:0]             cfg_pga_manual;
    wire [3:0]                        cfg_ffe_cursor;
    wire [`ALP_FFE_C_W-1:0]           cfg_ffe_init;
    wire [`ALP_FFE_C_W-1:0]           cfg_ffe_far;
    wire [9:0]                        cfg_preset_level;
    wire                              cfg_preset_write;
    wire [NP-1:0]                     preset_load;
    wire [NP-1:0]                     preset_far;
    wire [NP-1:0]                     level_far;
    wire [NP*10-1:0]                  far_log;
    wire [NP*`ALP_PGA_W-1:0]          cfg_held_pga;
    wire [NP*`ALP_PHASE_W-1:0]        cfg_held_phase;
    wire [NP*`ALP_FINE_W-1:0]         cfg_held_fine;
    wire [`ALP_FREQ_W-1:0]            cfg_held_freq;
    wire                              cfg_held_valid;
    wire [1:0]                        cfg_diag_pair;
    wire [`ALP_SHADOW_ADDR_W-1:0]     cfg_diag_start_tap;
    wire [15:0]                       cfg_diag_thresh;
    wire [`ALP_PGA_W-1:0]             cfg_diag_pga;
    wire [3:0]                        cfg_acq_log2;
    wire [3:0]                        cfg_acq_zero_band;
    wire [3:0]                        cfg_acq_retries;
    wire [3:0]                        cfg_acq_dd_windows;
    wire [`ALP_MU_W-1:0]              cfg_tim_ka;
    wire [`ALP_ACQ_THRESH_W-1:0]      cfg_acq_check;
    wire [`ALP_TIMER_W-1:0]           cfg_t_acq;
    wire [`ALP_TIMER_W-1:0]           cfg_t_w2wait;
    wire [`ALP_GEARS*`ALP_MU_W-1:0]   cfg_gear_ko;
    wire [NP-1:0]                     ffe_hold;
    wire [NP-1:0]                     tim_common_mask;
    wire [NP-1:0]                     tim_offset_run;
    wire [NP-1:0]                     tim_pair_start;
    wire [NP-1:0]                     tim_pair_retry;
    wire [15:0]                       acq_status;
    wire                              cfg_diag_start;
    wire                              op_start;
    wire [1:0]                        op_code;
    wire [`ALP_FILT_W-1:0]            op_filter;

    // Coefficient operations
    wire                              op_busy;
    wire                              op_done;
    wire                              op_error;
    wire                              op_aborted;
    wire [`ALP_FILTERS-1:0]           op_sel;
    wire                              op_snapshot;
    wire                              op_preload;
    wire                              shadow_wr_en;
    wire [`ALP_GROUP_W-1:0]           shadow_wr_group;
    wire [`ALP_GROUP_W-1:0]           shadow_rd_group;
    wire [XW-1:0]                     pre_data;
    wire [`ALP_FILTERS-1:0]           bank_valid;
    wire [`ALP_FILTERS-1:0]           bank_cleared;
    wire [`ALP_GROUP_W-1:0]           grp_next;
    wire                              scan_start;
    wire                              scan_busy;
    wire                              scan_done;
    wire [`ALP_SHADOW_ADDR_W-1:0]     scan_addr;
    wire [`ALP_COEF_W-1:0]            scan_data;
    wire                              diag_snap_req;

    // Sequencer outputs
    wire [1:0]                        tx_mode;
    wire                              tx_ready_flag;
    wire                              tx_short_flag;
    wire [NP-1:0]                     seq_tx_silence;
    wire [NP-1:0]                     ec_adapt;
    wire [NP-1:0]                     next_adapt;
    wire [NP-1:0]                     ffe_adapt;
    wire [NP-1:0]                     dfe_adapt;
    wire                              canc_off;
    wire                              seq_canc_off;
    wire [`ALP_FILTERS-1:0]           coef_clear;
    wire [`ALP_MU_W-1:0]              ec_mu;
    wire [`ALP_MU_W-1:0]              next_mu;
    wire [`ALP_MU_W-1:0]              ffe_mu;
    wire [`ALP_MU_W-1:0]              dfe_mu;
    wire [`ALP_MU_W-1:0]              agc_mu;
    wire [`ALP_MU_W-1:0]              blw_mu;
    wire [`ALP_MU_W-1:0]              tim_kp;
    wire [`ALP_MU_W-1:0]              tim_ki;
    wire [`ALP_MU_W-1:0]              tim_ko;
    wire                              agc_clear;
    wire                              agc_meas_echo;
    wire                              agc_meas_far;
    wire                              agc_set;
    wire [NP-1:0]                     rx_far_silent;
    wire                              dc_hold;
    wire                              gain_hold;
    wire                              tx_eot_flag;
    wire [3:0]                        canc_err_shift;
    wire                              blw_run;
    wire                              held_load;
    wire                              tim_loop_run;
    wire                              tim_loop_hold;
    wire                              tim_loop_clear;
    wire                              dsk_start;
    wire                              rx_enable;
    wire                              seq_idle;
    wire [4:0]                        seq_state;
    wire [`ALP_GEAR_W-1:0]            seq_gear;
    wire [`ALP_RSN_W-1:0]             seq_reason;
    wire                              ev_link_up;
    wire                              ev_link_down;
    wire                              ev_restart;
    wire                              diag_busy;
    wire                              diag_done;
    wire                              diag_ext;
    wire                              diag_result;
    wire                              tx_ext_en;
    wire [1:0]                        tx_ext_pair;
    wire                              pga_manual_en;
    wire [`ALP_PGA_W-1:0]             pga_manual;

    // Status from the datapath
    wire [NP*2*`ALP_ADC_W-1:0]        rx_dc;
    wire [NP*2*`ALP_FFE_X_W-1:0]      ffe_x;
    wire [NP*2*`ALP_SYM_W-1:0]        dec_sym;
    wire [NP*2*`ALP_SOFT_W-1:0]       dec_soft;
    wire [NP*2*`ALP_EQERR_W-1:0]      eq_err;
    wire [NP*`ALP_FINE_W-1:0]         fine_gain;
    wire [NP*2-1:0]                   clip_inc;
    wire [NP-1:0]                     agc_settled;
    wire [NP*`ALP_SAT_W-1:0]          pair_sat;
    wire [`ALP_SAT_W-1:0]             sat_event;
    wire                              tim_sat;
    wire                              full_rst_n;
    wire [NP-1:0]                     tim_code_walking;
    wire [NP*`ALP_TILT_W-1:0]         ffe_tilt;
    wire [`ALP_FREQ_W-1:0]            loop_freq;
    wire [3:0]                        tx_illegal_inc;
    wire [NP*`ALP_MSE_W-1:0]          mse;
    wire                              mse_valid;
    wire [NP*`ALP_SNR_W-1:0]          snr;
    wire [NP*`ALP_SNR_W-1:0]          snr_margin;
    wire [NP-1:0]                     energy_det;
    wire                              fault_found;
    wire [7:0]                        fault_tap;
    wire                              fault_short;
    wire [15:0]                       fault_amp;
    wire                              dsk_done;
    wire                              dsk_fail_skew;
    wire                              dsk_fail_timeout;
    wire [NP*4-1:0]                   dsk_offset;
    wire                              marker_seen;
    wire                              far_flags_valid;
    wire                              far_ready;
    wire                              far_short;
    wire                              far_eot;
    wire [NP*2-1:0]                   rx_five_level;
    wire                              clip_over;
    wire [NP-1:0]                     pair_pattern_ok;
    wire [NP-1:0]                     pair_inverted;

    wire [LW*NP-1:0]                  tx_lines;
    wire [XW-1:0]                     cap_data_pair [0:NP-1];
    wire [NP-1:0]                     cap_valid_pair;
    wire [`ALP_GROUP_W-1:0]           cap_group_pair [0:NP-1];
    wire [XW-1:0]                     cap_data;
    wire                              cap_valid;
    wire [`ALP_GROUP_W-1:0]           cap_group;

    // Transmit path and symbol delay lines
    alp_tx #(
        .BUILD_T(BUILD_T)
    ) u_tx (
        .clk               (clk),
        .rst_n             (core_rst_n),
        .s_pcs_tx_symbol   (s_pcs_tx_symbol),
        .s_pcs_tx_valid    (s_pcs_tx_valid),
        .s_pcs_tx_ready    (s_pcs_tx_ready),
        .tx_mode           (tx_mode),
        .tx_ready_flag     (tx_ready_flag),
        .tx_short_flag     (tx_short_flag),
        .tx_eot_flag       (tx_eot_flag),
        .seq_silence       (seq_tx_silence),
        .cfg_role_master   (cfg_role_master),
        .cfg_pattern_sel   (cfg_pattern_sel),
        .cfg_fixed_pattern (cfg_fixed_pattern),
        .cfg_silence       (cfg_silence),
        .cfg_shape_taps    (cfg_shape_taps),
        .cfg_bulk_delay    (cfg_bulk_delay),
        .cfg_diag_ext_en   (tx_ext_en),
        .cfg_diag_ext_pair (tx_ext_pair),
        .diag_copy         (diag_ext),
        .cfg_mode_100tx    (cfg_mode_100tx),
        .dac_code          (afe_dac_code),
        .tx_lines          (tx_lines),
        .illegal_inc       (tx_illegal_inc)
    );

    // Pair slices
    // Start the master's fine gain at 1.0, because it sets its PGA before any filter trains
    wire [`ALP_FINE_W-1:0] afe_fine_init;

    assign afe_fine_init = (cfg_role_master && !cfg_mode_100tx) ? FINE_ONE : cfg_fine_init;

    // Scale the master's cursor presets by the ratio that its AGC measured
    wire master_preset;

    assign master_preset = cfg_role_master && !cfg_mode_100tx;

    genvar p;
    generate
        for (p = 0; p < NP; p = p + 1) begin : g_pair
            wire [5:0] slice_clear;
            wire [5:0] slice_sel;

            assign slice_clear = {coef_clear[`ALP_FILT_DFE + p], coef_clear[`ALP_FILT_FFE + p],
                                  coef_clear[`ALP_FILT_NEXT + 3*p +: 3], coef_clear[`ALP_FILT_EC + p]};
            assign slice_sel   = {op_sel[`ALP_FILT_DFE + p], op_sel[`ALP_FILT_FFE + p],
                                  op_sel[`ALP_FILT_NEXT + 3*p +: 3], op_sel[`ALP_FILT_EC + p]};

            alp_pair_slice #(
                .BUILD_T(BUILD_T),
                .PAIR   (p)
            ) u_slice (
                .clk              (clk),
                .rst_n            (core_rst_n),
                .adc_sample       (afe_adc_sample[p*2*`ALP_ADC_W +: 2*`ALP_ADC_W]),
                .dac_code         (afe_dac_code[p*2*`ALP_DAC_W +: 2*`ALP_DAC_W]),
                .pga_code         (afe_pga_code[p*`ALP_PGA_W +: `ALP_PGA_W]),
                .tx_lines         (tx_lines),
                .grp_next         (grp_next),
                .ec_adapt         (ec_adapt[p]),
                .next_adapt       (next_adapt[p]),
                .ffe_adapt        (ffe_adapt[p]),
                .dfe_adapt        (dfe_adapt[p]),
                .canc_off         (canc_off),
                .coef_clear       (slice_clear),
                .ec_mu            (ec_mu),
                .next_mu          (next_mu),
                .ffe_mu           (ffe_mu),
                .dfe_mu           (dfe_mu),
                .agc_mu           (agc_mu),
                .blw_mu           (blw_mu),
                .agc_clear        (agc_clear),
                .agc_meas_echo    (agc_meas_echo),
                .agc_meas_far     (agc_meas_far),
                .agc_set          (agc_set),
                .blw_run          (blw_run),
                .dc_hold          (dc_hold),
                .gain_hold        (gain_hold),
                .far_silent       (rx_far_silent[p]),
                .ffe_hold         (ffe_hold[p]),
                .five_level       (rx_five_level[p*2 +: 2]),
                .err_shift        (canc_err_shift),
                .held_load        (held_load),
                .held_pga         (cfg_held_pga[p*`ALP_PGA_W +: `ALP_PGA_W]),
                .held_fine        (cfg_held_fine[p*`ALP_FINE_W +: `ALP_FINE_W]),
                .cfg_loopback     (cfg_loopback),
                .cfg_mode_100tx   (cfg_mode_100tx),
                .cfg_agc_target   (cfg_agc_target),
                .cfg_fine_init    (afe_fine_init),
                .cfg_pga_manual_en(pga_manual_en),
                .cfg_pga_manual   (pga_manual),
                .cfg_ffe_cursor   (cfg_ffe_cursor),
                .cfg_ffe_init     (cfg_ffe_init),
                .cfg_ffe_far      (cfg_ffe_far),
                .cfg_preset_level (cfg_preset_level),
                .cfg_preset_fine  (cfg_fine_init),
                .cfg_preset_scale (master_preset),
                .preset_write     (cfg_preset_write),
                .preset_load      (preset_load[p]),
                .preset_use_far   (preset_far[p]),
                .op_sel           (slice_sel),
                .op_snapshot      (op_snapshot),
                .op_preload       (op_preload),
                .pre_data         (pre_data),
                .cap_valid        (cap_valid_pair[p]),
                .cap_group        (cap_group_pair[p]),
                .cap_data         (cap_data_pair[p]),
                .rx_dc            (rx_dc[p*2*`ALP_ADC_W +: 2*`ALP_ADC_W]),
                .ffe_x            (ffe_x[p*2*`ALP_FFE_X_W +: 2*`ALP_FFE_X_W]),
                .dec_sym          (dec_sym[p*2*`ALP_SYM_W +: 2*`ALP_SYM_W]),
                .dec_soft         (dec_soft[p*2*`ALP_SOFT_W +: 2*`ALP_SOFT_W]),
                .eq_err           (eq_err[p*2*`ALP_EQERR_W +: 2*`ALP_EQERR_W]),
                .fine_gain        (fine_gain[p*`ALP_FINE_W +: `ALP_FINE_W]),
                .ffe_tilt         (ffe_tilt[p*`ALP_TILT_W +: `ALP_TILT_W]),
                .clip_inc         (clip_inc[p*2 +: 2]),
                .agc_settled      (agc_settled[p]),
                .log_far          (far_log[p*10 +: 10]),
                .level_far        (level_far[p]),
                .sat_event        (pair_sat[p*`ALP_SAT_W +: `ALP_SAT_W])
            );
        end
    endgenerate

    // Combine the pairs' capture buses
    assign cap_data  = cap_data_pair[0] | cap_data_pair[1] | cap_data_pair[2] | cap_data_pair[3];
    assign cap_group = cap_group_pair[0] | cap_group_pair[1] | cap_group_pair[2] | cap_group_pair[3];
    assign cap_valid = |cap_valid_pair;

    assign sat_event = pair_sat[0*`ALP_SAT_W +: `ALP_SAT_W] | pair_sat[1*`ALP_SAT_W +: `ALP_SAT_W] |
                       pair_sat[2*`ALP_SAT_W +: `ALP_SAT_W] | pair_sat[3*`ALP_SAT_W +: `ALP_SAT_W] |
                       {tim_sat, {(`ALP_SAT_W-1){1'b0}}};

    // Timing recovery, whose codes only a reset of both domains sets at once
    assign full_rst_n = core_rst_n | apb_rst_n;

    alp_timing u_timing (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .full_rst_n       (full_rst_n),
        .cfg_role_master  (cfg_role_master),
        .cfg_mode_100tx   (cfg_mode_100tx),
        .cfg_rx_pair      (cfg_rx_pair),
        .dec_sym          (dec_sym),
        .eq_err           (eq_err),
        .ffe_tilt         (ffe_tilt),
        .kp               (tim_kp),
        .ki               (tim_ki),
        .ko               (tim_ko),
        .ka               (cfg_tim_ka),
        .loop_run         (tim_loop_run),
        .loop_hold        (tim_loop_hold),
        .loop_clear       (tim_loop_clear),
        .common_mask      (tim_common_mask),
        .offset_run       (tim_offset_run),
        .pair_start       (tim_pair_start),
        .pair_retry       (tim_pair_retry),
        .cursor_hold      (ffe_hold),
        .energy_det       (energy_det),
        .held_load        (held_load),
        .held_phase       (cfg_held_phase),
        .held_freq        (cfg_held_freq),
        .phase_code       (afe_phase_code),
        .code_walking     (tim_code_walking),
        .loop_freq        (loop_freq),
        .sat_event        (tim_sat)
    );

    // Pair deskew and PCS receive output
    alp_deskew #(
        .BUILD_T(BUILD_T)
    ) u_deskew (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .dec_sym          (dec_sym),
        .dec_soft         (dec_soft),
        .start            (dsk_start),
        .rx_enable        (rx_enable),
        .cfg_mode_100tx   (cfg_mode_100tx),
        .cfg_rx_pair      (cfg_rx_pair),
        .cfg_loopback     (cfg_loopback),
        .m_pcs_rx_symbol  (m_pcs_rx_symbol),
        .m_pcs_rx_soft    (m_pcs_rx_soft),
        .m_pcs_rx_valid   (m_pcs_rx_valid),
        .done             (dsk_done),
        .fail_skew        (dsk_fail_skew),
        .fail_timeout     (dsk_fail_timeout),
        .offset           (dsk_offset),
        .pattern_ok       (pair_pattern_ok),
        .inverted         (pair_inverted),
        .marker_seen      (marker_seen),
        .far_flags_valid  (far_flags_valid),
        .far_ready        (far_ready),
        .far_short        (far_short),
        .far_eot          (far_eot),
        .rx_five_level    (rx_five_level)
    );

    // Diagnostics
    alp_diag u_diag (
        .clk              (clk),
        .rst_n            (core_rst_n),
        .dec_soft         (dec_soft),
        .eq_err           (eq_err),
        .clip_inc         (clip_inc),
        .cfg_clip_thresh  (cfg_clip_thresh),
        .cfg_ed_hi        (cfg_ed_hi),
        .cfg_ed_lo        (cfg_ed_lo),
        .cfg_snr_req      (cfg_snr_req),
        .cfg_diag_start_tap(cfg_diag_start_tap),
        .cfg_diag_thresh  (cfg_diag_thresh),
        .mse              (mse),
        .mse_valid        (mse_valid),
        .snr              (snr),
        .snr_margin       (snr_margin),
        .energy_det       (energy_det),
        .scan_start       (scan_start),
        .scan_pass        (diag_ext),
        .scan_addr        (scan_addr),
        .scan_data        (scan_data),
        .scan_busy        (scan_busy),
        .scan_done        (scan_done),
        .fault_found      (fault_found),
        .fault_tap        (fault_tap),
        .fault_short      (fault_short),
        .fault_amp        (fault_amp),
        .clip_over        (clip_over)
    );

    // Startup sequencer
    alp_seq #(
        .BUILD_T(BUILD_T)
    ) u_seq (
        .clk              (clk),
        .rst_n            (core_rst_n),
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
        .cfg_gear_manual  (cfg_gear_manual),
        .cfg_gear_force   (cfg_gear_force),
        .cfg_force_en     (cfg_force_en),
        .cfg_force_window (cfg_force_window),
        .cfg_mse_thresh   (cfg_mse_thresh),
        .cfg_err_shift_gear(cfg_err_shift_gear),
        .cfg_diag_start   (cfg_diag_start),
        .cfg_diag_pair    (cfg_diag_pair),
        .cfg_diag_pga     (cfg_diag_pga),
        .cfg_diag_ext_en  (cfg_diag_ext_en),
        .cfg_diag_ext_pair(cfg_diag_ext_pair),
        .cfg_pga_manual_en(cfg_pga_manual_en),
        .cfg_pga_manual   (cfg_pga_manual),
        .cfg_acq_log2     (cfg_acq_log2),
        .cfg_acq_zero_band(cfg_acq_zero_band),
        .cfg_acq_retries  (cfg_acq_retries),
        .cfg_acq_dd_windows(cfg_acq_dd_windows),
        .cfg_acq_check    (cfg_acq_check),
        .cfg_gear_ko      (cfg_gear_ko),
        .cfg_t_acq        (cfg_t_acq),
        .cfg_t_w2wait     (cfg_t_w2wait),
        .dec_sym          (dec_sym),
        .eq_err           (eq_err),
        .energy_det       (energy_det),
        .mse              (mse),
        .mse_valid        (mse_valid),
        .agc_settled      (agc_settled),
        .tim_code_walking (tim_code_walking),
        .level_far        (level_far),
        .dsk_done         (dsk_done),
        .dsk_fail_skew    (dsk_fail_skew),
        .dsk_fail_timeout (dsk_fail_timeout),
        .marker_seen      (marker_seen),
        .far_flags_valid  (far_flags_valid),
        .far_ready        (far_ready),
        .far_short        (far_short),
        .far_eot          (far_eot),
        .clip_over        (clip_over),
        .bank_valid       (bank_valid),
        .diag_done        (diag_done),
        .scan_done        (scan_done),
        .ffe_hold         (ffe_hold),
        .tim_common_mask  (tim_common_mask),
        .tim_offset_run   (tim_offset_run),
        .tim_pair_start   (tim_pair_start),
        .tim_pair_retry   (tim_pair_retry),
        .acq_status       (acq_status),
        .preset_load      (preset_load),
        .preset_far       (preset_far),
        .tx_mode          (tx_mode),
        .tx_ready_flag    (tx_ready_flag),
        .tx_short_flag    (tx_short_flag),
        .tx_eot_flag      (tx_eot_flag),
        .tx_silence       (seq_tx_silence),
        .ec_adapt         (ec_adapt),
        .next_adapt       (next_adapt),
        .ffe_adapt        (ffe_adapt),
        .dfe_adapt        (dfe_adapt),
        .canc_off         (seq_canc_off),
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
        .agc_clear        (agc_clear),
        .agc_meas_echo    (agc_meas_echo),
        .agc_meas_far     (agc_meas_far),
        .agc_set          (agc_set),
        .blw_run          (blw_run),
        .rx_far_silent    (rx_far_silent),
        .dc_hold          (dc_hold),
        .gain_hold        (gain_hold),
        .err_shift        (canc_err_shift),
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
        .state            (seq_state),
        .gear             (seq_gear),
        .reason           (seq_reason),
        .link_up          (link_up),
        .ev_link_up       (ev_link_up),
        .ev_link_down     (ev_link_down),
        .ev_restart       (ev_restart)
    );

    // Tie canc_off low in build G, which has no 100BASE-TX mode, so that no sequencer path reaches the lanes
    assign canc_off = (BUILD_T != 0) && seq_canc_off;

    // Snapshot, preload and scan operations on the core side
    alp_coef_ctl u_coef_ctl (
        .clk              (clk),
        .core_rst_n       (core_rst_n),
        .apb_rst_n        (apb_rst_n),
        .op_start         (op_start),
        .op_code          (op_code),
        .op_filter        (op_filter),
        .cfg_mode_100tx   (cfg_mode_100tx),
        .seq_idle         (seq_idle),
        .diag_snap_req    (diag_snap_req),
        .cfg_diag_pair    (cfg_diag_pair),
        .op_busy          (op_busy),
        .op_done          (op_done),
        .op_error         (op_error),
        .op_aborted       (op_aborted),
        .diag_done        (diag_done),
        .grp_next         (grp_next),
        .op_sel           (op_sel),
        .op_snapshot      (op_snapshot),
        .op_preload       (op_preload),
        .cap_valid        (cap_valid),
        .cap_group        (cap_group),
        .shadow_wr_en     (shadow_wr_en),
        .shadow_wr_group  (shadow_wr_group),
        .shadow_rd_group  (shadow_rd_group),
        .bank_cleared     (bank_cleared),
        .bank_valid       (bank_valid),
        .scan_start       (scan_start),
        .scan_busy        (scan_busy),
        .scan_done        (scan_done)
    );

    // Register file and shadow buffer
    alp_regs #(
        .BUILD_T(BUILD_T)
    ) u_regs (
        .clk              (clk),
        .apb_rst_n        (apb_rst_n),
        .core_rst_n       (core_rst_n),
        .s_apb_paddr      (s_apb_paddr),
        .s_apb_psel       (s_apb_psel),
        .s_apb_penable    (s_apb_penable),
        .s_apb_pwrite     (s_apb_pwrite),
        .s_apb_pwdata     (s_apb_pwdata),
        .s_apb_prdata     (s_apb_prdata),
        .s_apb_pready     (s_apb_pready),
        .s_apb_pslverr    (s_apb_pslverr),
        .irq              (irq),
        .cfg_link_en      (cfg_link_en),
        .cfg_role_master  (cfg_role_master),
        .cfg_retrain_held (cfg_retrain_held),
        .cfg_use_loaded   (cfg_use_loaded),
        .cfg_restart      (cfg_restart),
        .cfg_mode_100tx   (cfg_mode_100tx),
        .cfg_rx_pair      (cfg_rx_pair),
        .cfg_loopback     (cfg_loopback),
        .cfg_pattern_sel  (cfg_pattern_sel),
        .cfg_fixed_pattern(cfg_fixed_pattern),
        .cfg_silence      (cfg_silence),
        .cfg_shape_taps   (cfg_shape_taps),
        .cfg_bulk_delay   (cfg_bulk_delay),
        .cfg_diag_ext_en  (cfg_diag_ext_en),
        .cfg_diag_ext_pair(cfg_diag_ext_pair),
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
        .cfg_gear_manual  (cfg_gear_manual),
        .cfg_gear_force   (cfg_gear_force),
        .cfg_force_en     (cfg_force_en),
        .cfg_force_window (cfg_force_window),
        .cfg_err_shift_gear(cfg_err_shift_gear),
        .cfg_fine_init    (cfg_fine_init),
        .cfg_clip_thresh  (cfg_clip_thresh),
        .cfg_ed_hi        (cfg_ed_hi),
        .cfg_ed_lo        (cfg_ed_lo),
        .cfg_mse_thresh   (cfg_mse_thresh),
        .cfg_snr_req      (cfg_snr_req),
        .cfg_agc_target   (cfg_agc_target),
        .cfg_pga_manual_en(cfg_pga_manual_en),
        .cfg_pga_manual   (cfg_pga_manual),
        .cfg_ffe_cursor   (cfg_ffe_cursor),
        .cfg_ffe_init     (cfg_ffe_init),
        .cfg_ffe_far      (cfg_ffe_far),
        .cfg_preset_level (cfg_preset_level),
        .cfg_preset_write (cfg_preset_write),
        .cfg_held_pga     (cfg_held_pga),
        .cfg_held_phase   (cfg_held_phase),
        .cfg_held_fine    (cfg_held_fine),
        .cfg_held_freq    (cfg_held_freq),
        .cfg_held_valid   (cfg_held_valid),
        .cfg_diag_start   (cfg_diag_start),
        .cfg_diag_pair    (cfg_diag_pair),
        .cfg_diag_start_tap(cfg_diag_start_tap),
        .cfg_diag_thresh  (cfg_diag_thresh),
        .cfg_diag_pga     (cfg_diag_pga),
        .cfg_acq_log2     (cfg_acq_log2),
        .cfg_acq_zero_band(cfg_acq_zero_band),
        .cfg_acq_retries  (cfg_acq_retries),
        .cfg_acq_dd_windows(cfg_acq_dd_windows),
        .cfg_tim_ka       (cfg_tim_ka),
        .cfg_acq_check    (cfg_acq_check),
        .cfg_t_acq        (cfg_t_acq),
        .cfg_t_w2wait     (cfg_t_w2wait),
        .cfg_gear_ko      (cfg_gear_ko),
        .op_start         (op_start),
        .op_code          (op_code),
        .op_filter        (op_filter),
        .op_busy          (op_busy),
        .op_done          (op_done),
        .op_error         (op_error),
        .op_aborted       (op_aborted),
        .bank_valid       (bank_valid),
        .shadow_wr_en     (shadow_wr_en),
        .shadow_wr_group  (shadow_wr_group),
        .shadow_wr_data   (cap_data),
        .shadow_rd_group  (shadow_rd_group),
        .shadow_rd_data   (pre_data),
        .scan_busy        (scan_busy),
        .scan_addr        (scan_addr),
        .scan_data        (scan_data),
        .seq_state        (seq_state),
        .seq_gear         (seq_gear),
        .seq_reason       (seq_reason),
        .acq_status       (acq_status),
        .acq_preset       (preset_far),
        .far_log          (far_log),
        .link_up          (link_up),
        .ev_link_up       (ev_link_up),
        .ev_link_down     (ev_link_down),
        .ev_restart       (ev_restart),
        .diag_busy        (diag_busy),
        .diag_done        (diag_result),
        .fault_found      (fault_found),
        .fault_tap        (fault_tap),
        .fault_short      (fault_short),
        .fault_amp        (fault_amp),
        .mse              (mse),
        .snr              (snr),
        .snr_margin       (snr_margin),
        .energy_det       (energy_det),
        .pga_code         (afe_pga_code),
        .phase_code       (afe_phase_code),
        .fine_gain        (fine_gain),
        .loop_freq        (loop_freq),
        .clip_inc         (clip_inc),
        .tx_illegal_inc   (tx_illegal_inc),
        .dsk_offset       (dsk_offset),
        .pattern_ok       (pair_pattern_ok),
        .pair_inverted    (pair_inverted),
        .sat_event        (sat_event)
    );

endmodule
