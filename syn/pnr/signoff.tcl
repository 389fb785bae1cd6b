# Sign-off checks of one routed unit

set results $::env(ALP_RESULTS)
set platform $::env(FLOW_HOME)/platforms/ihp-sg13g2

# Load the routed unit at both corners, with the extracted parasitics of the flow's last step
define_corners slow fast
read_liberty -corner slow $platform/lib/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $platform/lib/sg13g2_stdcell_fast_1p32V_m40C.lib
read_db $results/6_final.odb
read_sdc $::env(ALP_SDC)
foreach corner {slow fast} {
    read_spef -corner $corner $results/6_final.spef
}
set_propagated_clock [all_clocks]

# Count signal nets with two or more pins and no routed wire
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

# Ports without a delay, endpoints without a check, registers without a clock, loops
puts "signoff: check_setup begin"
check_setup -verbose -no_input_delay -unconstrained_endpoints -no_clock -loops -generated_clocks
puts "signoff: check_setup end"

# Worst setup and hold slack at each corner
foreach corner {slow fast} {
    foreach {delay check} {max setup min hold} {
        set paths [find_timing_paths -path_delay $delay -corner $corner -group_path_count 1]
        if {[llength $paths] == 0} {
            puts "signoff: ${check}_slack_$corner none"
            continue
        }
        set path [lindex $paths 0]
        puts [format "signoff: %s_slack_%s %.3f %s" $check $corner [get_property $path slack] \
            [get_full_name [get_property $path endpoint]]]
    }
}

# Worst paths in full for the log
report_checks -path_delay max -corner slow -format full_clock_expanded
report_checks -path_delay min -corner fast -format full_clock_expanded

# Slew and capacitance limits of the library, over both corners. Neither the library nor the
# constraints set a fanout limit.
puts "signoff: slew_violations [sta::max_slew_violation_count]"
puts "signoff: cap_violations [sta::max_capacitance_violation_count]"
report_check_types -max_slew -max_capacitance -violators

# Process antenna rules on the routed wires
puts "signoff: antenna_nets [check_antennas]"

# Instance count and standard-cell area of the routed unit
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
