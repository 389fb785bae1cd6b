# Timing repair after the clock tree

# Repair setup and hold as the flow does after its clock tree, without its cap of 20% of the
# instances on inserted buffers. The symbol delay lines and alignment histories are chains of
# flip-flops, and each link needs a hold buffer against the hold uncertainty of the constraints.
estimate_parasitics -placement
repair_timing -setup_margin 0 -hold_margin $::env(HOLD_SLACK_MARGIN) -repair_tns 100 \
    -match_cell_footprint -max_buffer_percent 100 -verbose

# Legalize the inserted buffers
detailed_placement
check_placement -verbose
