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

# Before placement the resets are unbuffered, so only data pins of flops are timed. Latch endpoints
# borrow time and pass it on to the flops behind them.
set flops [all_registers -edge_triggered -data_pins]
report_checks -path_delay max -to $flops -group_path_count 20 -endpoint_path_count 1 -format end
report_checks -path_delay max -to $flops

# Sort the flop data pins by the unit that holds them
set units {u_ec u_next u_ffe u_dfe u_afe_ctl u_tx u_timing u_deskew u_diag u_seq u_coef_ctl u_regs}
foreach unit $units {
    set pins($unit) {}
}
set pins(other) {}
foreach pin $flops {
    set name [get_full_name $pin]
    set owner other
    foreach unit $units {
        if {[string first "$unit/" $name] >= 0} {
            set owner $unit
            break
        }
    }
    lappend pins($owner) $pin
}

# Worst slack per unit, then the worst of all
set worst {}
foreach unit [concat $units other] {
    if {[llength $pins($unit)] == 0} {
        continue
    }
    set path [lindex [find_timing_paths -path_delay max -to $pins($unit) -group_path_count 1] 0]
    if {$path eq ""} {
        continue
    }
    lappend worst [list $unit [get_property $path slack] [get_full_name [get_property $path endpoint]]]
}
if {[llength $worst] == 0} {
    puts "sta: no timed flop endpoint"
    exit 1
}
set worst [lsort -real -index 1 $worst]
puts "sta: worst setup slack per unit, flop data pins"
foreach entry $worst {
    puts [format "sta:   %-12s %8.3f ns  %s" [lindex $entry 0] [lindex $entry 1] [lindex $entry 2]]
}
puts [format "worst slack max %.3f" [lindex [lindex $worst 0] 1]]
