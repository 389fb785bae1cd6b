# Snapshot consistency: a snapshot of an echo or NEXT canceller that ends without error holds, in the
# clock of its completion, the bank as the filter used it in the clock after the four snapshot clocks,
# and zero beyond the filter's taps. One 32-tap echo canceller and three 24-tap NEXT cancellers with
# 14-bit states and a 40-word shadow buffer, adapting, cleared, held and preloaded at random, with
# either reset and gating at any clock. Unbounded proof by 8-induction.

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang --single-unit -D ALP_SYNTH -D ALP_FORMAL -I . alp_snapshot_formal.sv alp_formal_cells.v alp_clock_gate.v alp_coef_bank.v alp_sum_tree.v alp_canc_select.v alp_canc_step.v alp_canc_lane.v alp_canc_core.v alp_ec.v alp_next.v alp_coef_ctl.v alp_regs_shadow.v alp_snapshot_check.sv --top alp_snapshot_formal
prep -top alp_snapshot_formal

[files]
alp_snapshot_formal.sv
alp_formal_cells.v
../../../rtl/alp_defines.vh
../../../rtl/alp_canc_taper.vh
../../../rtl/alp_clock_gate.v
../../../rtl/alp_coef_bank.v
../../../rtl/alp_sum_tree.v
../../../rtl/alp_canc_select.v
../../../rtl/alp_canc_step.v
../../../rtl/alp_canc_lane.v
../../../rtl/alp_canc_core.v
../../../rtl/alp_ec.v
../../../rtl/alp_next.v
../../../rtl/alp_coef_ctl.v
../../../rtl/alp_regs_shadow.v
../../../dv/checkers/alp_snapshot_check.sv
