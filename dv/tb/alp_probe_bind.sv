// Probe points of the replay log, bound into every end

`ifdef ALP_PROBE

`include "alp_defines.vh"

bind alp_pair_slice alp_probe_slice #(
    .PAIR(PAIR),
    .X_W($bits(ffe_x) / 2),
    .CONTROLS(41),
    .CONTROL_NAMES({
      "ec_adapt next_adapt ffe_adapt dfe_adapt canc_off coef_clear ",
      "ec_mu next_mu ffe_mu dfe_mu agc_mu blw_mu agc_clear agc_meas_echo agc_meas_far agc_set ",
      "blw_run dc_hold gain_hold far_silent five_level err_shift held_load held_pga held_fine ",
      "cfg_loopback cfg_mode_100tx cfg_agc_target cfg_fine_init cfg_pga_manual_en ",
      "cfg_pga_manual cfg_ffe_cursor cfg_ffe_init op_sel op_snapshot op_preload ",
      "ffe_hold preset_load preset_use_far cfg_ffe_far preset_shift"
    })
) u_probe_slice (
    .clk(clk),
    .adc_sample(adc_sample),
    .line_head(tx_lines[PAIR*`ALP_LINE_W+:2*`ALP_SYM_W]),
    .ffe_x(ffe_x),
    .pga_code(pga_code),
    .fine_gain(fine_gain),
    .controls({
      16'(ec_adapt),
      16'(next_adapt),
      16'(ffe_adapt),
      16'(dfe_adapt),
      16'(canc_off),
      16'(coef_clear),
      16'(ec_mu),
      16'(next_mu),
      16'(ffe_mu),
      16'(dfe_mu),
      16'(agc_mu),
      16'(blw_mu),
      16'(agc_clear),
      16'(agc_meas_echo),
      16'(agc_meas_far),
      16'(agc_set),
      16'(blw_run),
      16'(dc_hold),
      16'(gain_hold),
      16'(far_silent),
      16'(five_level),
      16'(err_shift),
      16'(held_load),
      16'(held_pga),
      16'(held_fine),
      16'(cfg_loopback),
      16'(cfg_mode_100tx),
      16'(cfg_agc_target),
      16'(cfg_fine_init),
      16'(cfg_pga_manual_en),
      16'(cfg_pga_manual),
      16'(cfg_ffe_cursor),
      16'(cfg_ffe_init),
      16'(op_sel),
      16'(op_snapshot),
      16'(op_preload),
      16'(ffe_hold),
      16'(preset_load),
      16'(preset_use_far),
      16'(cfg_ffe_far),
      16'(u_afe_ctl.u_agc.shift_reg)
    }),
    .op_sel(op_sel),
    .op_preload(op_preload),
    .grp_phase(grp_phase),
    .pre_data(pre_data),
    .cap_valid(cap_valid),
    .cap_group(cap_group),
    .cap_data(cap_data)
);

bind alp_ffe alp_probe_value #(
    .FIELD(alp_probe_pkg::F_Y),
    .W($bits(y) / 2),
    .SEEN_BIT(alp_probe_pkg::SEEN_FFE)
) u_probe_y (
    .clk  (clk),
    .value(y)
);

bind alp_ec alp_probe_value #(
    .FIELD(alp_probe_pkg::F_EC_EST),
    .W($bits(est) / 2),
    .SEEN_BIT(alp_probe_pkg::SEEN_EC)
) u_probe_est (
    .clk  (clk),
    .value(est)
);

bind alp_ec alp_probe_value #(
    .FIELD(alp_probe_pkg::F_CANC_ERR),
    .W($bits(canc_err) / 2),
    .SEEN_BIT(alp_probe_pkg::SEEN_CANC_ERR)
) u_probe_canc_err (
    .clk  (clk),
    .value(canc_err)
);

bind alp_next alp_probe_value #(
    .FIELD(alp_probe_pkg::F_NEXT_EST),
    .W($bits(est) / 2),
    .SEEN_BIT(alp_probe_pkg::SEEN_NEXT)
) u_probe_est (
    .clk  (clk),
    .value(est)
);

bind alp_dfe alp_probe_value #(
    .FIELD(alp_probe_pkg::F_DEC_SYM),
    .W($bits(dec_sym) / 2),
    .SEEN_BIT(alp_probe_pkg::SEEN_DFE)
) u_probe_dec_sym (
    .clk  (clk),
    .value(dec_sym)
);

bind alp_dfe alp_probe_value #(
    .FIELD(alp_probe_pkg::F_DEC_SOFT),
    .W($bits(dec_soft) / 2),
    .SEEN_BIT(alp_probe_pkg::SEEN_DFE)
) u_probe_dec_soft (
    .clk  (clk),
    .value(dec_soft)
);

bind alp_dfe alp_probe_value #(
    .FIELD(alp_probe_pkg::F_EQ_ERR),
    .W($bits(eq_err) / 2),
    .SEEN_BIT(alp_probe_pkg::SEEN_DFE)
) u_probe_eq_err (
    .clk  (clk),
    .value(eq_err)
);

bind alp_seq alp_probe_seq u_probe_seq (
    .clk    (clk),
    .state  (state),
    .gear   (gear),
    .reason (reason),
    .link_up(link_up),
    .tx_mode(tx_mode)
);

bind alp_timing alp_probe_timing u_probe_timing (
    .clk(clk),
    .cfg_role_master(cfg_role_master),
    .cfg_mode_100tx(cfg_mode_100tx),
    .cfg_rx_pair(cfg_rx_pair),
    .ffe_tilt(ffe_tilt),
    .kp(kp),
    .ki(ki),
    .ko(ko),
    .ka(ka),
    .loop_run(loop_run),
    .loop_hold(loop_hold),
    .common_mask(common_mask),
    .offset_run(offset_run),
    .pair_start(pair_start),
    .pair_retry(pair_retry),
    .cursor_hold(cursor_hold),
    .energy_det(energy_det),
    .loop_clear(loop_clear),
    .held_load(held_load),
    .held_phase(held_phase),
    .held_freq(held_freq),
    .phase_code(phase_code),
    .code_walking(code_walking),
    .loop_freq(loop_freq),
    .sat_event(sat_event)
);

bind alp_seq alp_probe_acq u_probe_acq (
    .clk(clk),
    .acq_status(acq_status),
    .cfg_acq_log2(cfg_acq_log2),
    .cfg_acq_zero_band(cfg_acq_zero_band),
    .cfg_acq_retries(cfg_acq_retries),
    .cfg_acq_dd_windows(cfg_acq_dd_windows),
    .cfg_acq_check(cfg_acq_check),
    .cfg_gear_ko(cfg_gear_ko),
    .cfg_gear_manual(cfg_gear_manual),
    .cfg_gear_force(cfg_gear_force),
    .cfg_err_shift_gear(cfg_err_shift_gear),
    .cfg_gear(cfg_gear),
    .cfg_t_acq(cfg_t_acq)
);

`endif
