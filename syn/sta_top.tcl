# Slow-corner timing of the synthesized top level before placement

set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2

puts "sta: alp_top at the slow corner before placement"
read_lef $platform/lef/sg13g2_tech.lef
read_lef $platform/lef/sg13g2_stdcell.lef
read_liberty $::env(ALP_LIBERTY_SLOW)
read_verilog $::env(ALP_NETLIST)
link_design alp_top
read_sdc syn/alp.sdc

# Buffer the high-fanout nets as placement would, so that an unbuffered net does not hide the logic depth
puts "sta: buffering high-fanout nets"
set_max_fanout 16 [current_design]
repair_design -max_wire_length 0

# Before placement the resets are unbuffered, so only data pins of flops are timed
set flops [all_registers -edge_triggered -data_pins]
report_checks -path_delay max -to $flops -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -path_delay max -to $flops
report_worst_slack -max
