# Alphard-PHY timing constraints

set clk_period 16.0
set clk_port   [get_ports clk]

create_clock -name clk -period $clk_period $clk_port

# In slave mode each backward step of phase code A shortens one clock by 1/256 of its period
# (62.5 ps at 16 ns), about one clock in twenty at 200 ppm, so that step is added to the
# setup margin of 0.3 ns for skew and jitter. Hold is not affected by a shorter period. A core
# reset walks the code forward, and the larger jump in a reset of both domains falls in a clock
# that ends inside that reset.
set code_step [expr {$clk_period / 256.0}]
set_clock_uncertainty -setup [expr {0.3 + $code_step}] [get_clocks clk]
set_clock_uncertainty -hold 0.3 [get_clocks clk]

# Converter, PCS, APB and reset ports
set_input_delay  -max [expr {0.30 * $clk_period}] -clock clk [all_inputs -no_clocks]
set_input_delay  -min [expr {0.05 * $clk_period}] -clock clk [all_inputs -no_clocks]
set_output_delay -max [expr {0.30 * $clk_period}] -clock clk [all_outputs]
set_output_delay -min [expr {0.00 * $clk_period}] -clock clk [all_outputs]
