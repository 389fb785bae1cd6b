# Timing recovery: every phase code moves at most one step per clock, modulo 128.
# Unbounded proof by k-induction at depth 4 over every input sequence, in both roles and modes, through core resets.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read -formal alp_defines.vh alp_afe_clamp.v alp_timing_product.v alp_timing.v
read -formal alp_timing_formal.sv
prep -top alp_timing_formal

[files]
../../../rtl/alp_defines.vh
../../../rtl/alp_afe_clamp.v
../../../rtl/alp_timing_product.v
../../../rtl/alp_timing.v
alp_timing_formal.sv
