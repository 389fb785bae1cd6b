# Slow-corner timing of the synthesized top level before placement

set netlist $::env(ALP_NETLIST)
set liberty $::env(ALP_LIBERTY_SLOW)

puts "sta: alp_top at the slow corner before placement"
read_liberty $liberty
read_verilog $netlist
link_design alp_top
read_sdc syn/alp.sdc

# Before placement the resets are unbuffered, so only data pins of flops are timed
set flops [all_registers -edge_triggered -data_pins]
report_checks -path_delay max -to $flops -group_path_count 10 -endpoint_path_count 1 -format end
report_checks -path_delay max -to $flops
report_worst_slack -max
