# Layout sign-off checks

set results $::env(ALP_RESULTS)
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2

# Load the routed unit at both corners
define_corners slow fast
read_liberty -corner slow $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
read_db $results/6_final.odb
read_sdc $::env(ALP_SDC)

# Take the parasitics that the flow extracted after routing. The platform has one RC rule set,
# so both corners read the same file.
foreach corner {slow fast} {
    read_spef -corner $corner $results/6_final.spef
}
set_propagated_clock [all_clocks]

# Count signal nets without a routed wire
set block [ord::get_db_block]
set unrouted 0
set signal 0
foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
        continue
    }
    incr signal
    if {[$net getWire] eq "NULL"} {
        incr unrouted
        if {$unrouted <= 20} {
            puts "signoff: unrouted net [$net getName]"
        }
    }
}
puts "signoff: signal_nets $signal"
puts "signoff: unrouted_nets $unrouted"

# Count nets whose extracted wire misses a pin. A driver without any parasitics has no load.
set partial -1
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
foreach line [split [sta::redirect_string_end] "\n"] {
    if {[regexp {Found ([0-9]+) partially unannotated drivers} $line -> count]} {
        set partial $count
    }
}
puts "signoff: partial_nets $partial"

# Check the power and ground grids
foreach net {VDD VSS} {
    puts "signoff: grid_faults_$net [expr {[check_power_grid -net $net] ? 0 : 1}]"
}

# Check the constraints on the loaded design
puts "signoff: check_setup begin"
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints -multiple_clock \
    -no_clock -loops -generated_clocks
puts "signoff: check_setup end"

# Report the worst setup and hold slack of each corner over every path group
foreach corner {slow fast} {
    foreach {delay check} {max setup min hold} {
        set paths [find_timing_paths -path_delay $delay -corner $corner -sort_by_slack \
            -group_path_count 1 -endpoint_path_count 1]
        if {[llength $paths] == 0} {
            puts "signoff: ${check}_slack_$corner none"
            continue
        }
        set path [lindex $paths 0]
        puts [format "signoff: %s_slack_%s %.6f %s" $check $corner [get_property $path slack] \
            [get_full_name [get_property $path endpoint]]]
    }
}

# Report the worst setup slack into flip-flops and output ports alone, because a latch input
# that borrows time has a slack of exactly zero
set registered [concat [all_registers -edge_triggered -data_pins] [all_outputs]]
foreach corner {slow fast} {
    set paths [find_timing_paths -path_delay max -corner $corner -to $registered -sort_by_slack \
        -group_path_count 1 -endpoint_path_count 1]
    if {[llength $paths] == 0} {
        puts "signoff: flop_setup_slack_$corner none"
        continue
    }
    set path [lindex $paths 0]
    puts [format "signoff: flop_setup_slack_%s %.6f %s" $corner [get_property $path slack] \
        [get_full_name [get_property $path endpoint]]]
}

# Print the worst paths of each corner
foreach corner {slow fast} {
    report_checks -path_delay max -corner $corner -format full_clock_expanded
    report_checks -path_delay min -corner $corner -format full_clock_expanded
}

# Count slew and capacitance violations over both corners
puts "signoff: slew_violations [sta::max_slew_violation_count]"
puts "signoff: cap_violations [sta::max_capacitance_violation_count]"
report_check_types -max_slew -max_capacitance -violators

# Check the antenna rules on the routed wires
puts "signoff: antenna_nets [check_antennas]"

# Report cells and areas, fill and decap cells left out
set dbu [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isFiller] || [string match "*fill*" [$master getName]] || [string match "*decap*" [$master getName]]} {
        continue
    }
    incr cells
    set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
puts [format "signoff: cells %d" $cells]
puts [format "signoff: cell_area %.1f" $area]
set die [$block getDieArea]
puts [format "signoff: die_area %.1f" [expr {double([$die dx]) * [$die dy] / ($dbu * $dbu)}]]
puts "signoff: done"
