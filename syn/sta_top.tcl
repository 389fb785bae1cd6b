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

# Report the flop data pins. Latch endpoints borrow time and pass it on to the flops behind them.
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

# Time both resets in one clock to the flop data pins, the output ports and every endpoint
puts "sta: reset paths in one clock"
foreach reset {core_rst_n apb_rst_n} {
    set port [get_ports $reset]
    report_checks -path_delay max -from $port -to $flops
    report_checks -path_delay max -from $port -to [all_outputs] -group_path_count 10 -endpoint_path_count 1 -format end
    report_checks -path_delay min -from $port -group_path_count 5 -endpoint_path_count 1 -format end
    set reached [find_timing_paths -path_delay max -from $port -to $flops -group_path_count 1000000 -endpoint_path_count 1]
    puts "sta: $reset reaches [llength $reached] flop data pins"
    foreach {target endpoints} [list flops $flops outputs [all_outputs] every {}] {
        foreach delay {max min} {
            set to {}
            if {$target ne "every"} {
                set to [list -to $endpoints]
            }
            set path [lindex [find_timing_paths -path_delay $delay -from $port {*}$to -group_path_count 1] 0]
            if {$path ne ""} {
                puts [format "reset slack %s %s %s %.3f %s" $delay $reset $target [get_property $path slack] \
                    [get_full_name [get_property $path endpoint]]]
                continue
            }

            # Tell a port that reaches no endpoint from one whose paths carry no constraint
            set path [lindex [find_timing_paths -unconstrained -path_delay $delay -from $port {*}$to -group_path_count 1] 0]
            if {$path ne ""} {
                puts "reset slack $delay $reset $target untimed"
            } else {
                puts "reset slack $delay $reset $target none"
            }
        }
    }
}
