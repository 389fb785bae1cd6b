# Unrolled DFE equals the serial DFE at four taps, 4-bit coefficients and 6-bit input.
# Unbounded proof by 1-induction: histories equal and legal is the inductive invariant.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read -formal alp_dfe_core.v
read -formal alp_dfe_formal.sv
prep -top alp_dfe_formal

[files]
../../../rtl/alp_dfe_core.v
alp_dfe_formal.sv
