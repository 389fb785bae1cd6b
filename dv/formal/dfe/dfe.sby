# Unrolled DFE with its subtraction point equals the serial DFE at four taps, 4-bit
# coefficients, 5-bit FFE output and 6-bit estimates, both alphabets and the silent mode.
# Unbounded proof by 4-induction: once the pipeline is full, equal legal histories and equal
# slicer inputs hold forever.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read -formal alp_dfe_core.v
read -formal alp_dfe_formal.sv
prep -top alp_dfe_formal

[files]
../../../rtl/alp_dfe_core.v
alp_dfe_formal.sv
