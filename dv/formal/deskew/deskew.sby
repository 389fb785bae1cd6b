# Deskew FIFO: while done is high every input symbol leaves once, in order, at the fixed offset.
# Unbounded proof by k-induction; the FIFO and the own copy are fully determined after five clocks.

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read -formal alp_defines.vh alp_deskew_frame.v alp_deskew.v
read -formal alp_deskew_formal.sv
prep -top alp_deskew_formal

[files]
../../../rtl/alp_defines.vh
../../../rtl/alp_deskew_frame.v
../../../rtl/alp_deskew.v
alp_deskew_formal.sv
