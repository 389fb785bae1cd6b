+incdir+rtl
rtl/alp_clock_gate.v
rtl/alp_sat_add.v
rtl/alp_coef_bank.v
rtl/alp_tx.v
rtl/alp_afe_ctl.v
rtl/alp_ec.v
rtl/alp_next.v
rtl/alp_ffe.v
rtl/alp_dfe.v
rtl/alp_pair_slice.v
rtl/alp_timing.v
rtl/alp_deskew.v
rtl/alp_diag.v
rtl/alp_seq.v
rtl/alp_coef_ctl.v
rtl/alp_regs.v
rtl/alp_top.v
