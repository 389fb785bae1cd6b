# Slow-corner timing of one synthesized unit

set top     $::env(ALP_TOP)
set netlist $::env(ALP_NETLIST)
set liberty $::env(ALP_LIBERTY_SLOW)

puts "sta: $top at the slow corner, 16 ns clock"
read_liberty $liberty
read_verilog $netlist
link_design $top

# Inputs come from flops in neighbouring units; allow their clock-to-output and wiring
create_clock -name clk -period 16.0 [get_ports clk]
set_input_delay 1.5 -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay 0.0 -clock clk [all_outputs]

# Report flop endpoints; latch endpoints borrow time and pass it on to the flops behind them
set flops [all_registers -edge_triggered -data_pins]
report_checks -path_delay max -to $flops -group_path_count 5 -endpoint_path_count 1 -format end
report_checks -path_delay max -to $flops
report_worst_slack -max
