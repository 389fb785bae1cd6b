+incdir+rtl
rtl/alp_clock_gate.v
rtl/alp_coef_bank.v
rtl/alp_tx.v
rtl/alp_afe_clamp.v
rtl/alp_afe_round_shift.v
rtl/alp_afe_mean.v
rtl/alp_afe_fine.v
rtl/alp_afe_agc.v
rtl/alp_afe_ctl.v
rtl/alp_timing_product.v
rtl/alp_sum_tree.v
rtl/alp_canc_select.v
rtl/alp_canc_step.v
rtl/alp_canc_lane.v
rtl/alp_canc_core.v
rtl/alp_ec.v
rtl/alp_next.v
rtl/alp_ffe_clamp.v
rtl/alp_ffe_tree.v
rtl/alp_ffe.v
rtl/alp_dfe_core.v
rtl/alp_dfe.v
rtl/alp_pair_slice.v
rtl/alp_timing.v
rtl/alp_deskew_frame.v
rtl/alp_deskew.v
rtl/alp_diag_log.v
rtl/alp_diag.v
rtl/alp_seq_out.v
rtl/alp_seq_timer.v
rtl/alp_seq_link.v
rtl/alp_seq_fsm.v
rtl/alp_seq_acq.v
rtl/alp_seq.v
rtl/alp_coef_ctl.v
rtl/alp_regs_shadow.v
rtl/alp_regs_cfg.v
rtl/alp_regs_status.v
rtl/alp_regs.v
rtl/alp_top.v
