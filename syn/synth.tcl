# Synthesis with area per module

set top     $::env(ALP_TOP)
set flist   $::env(ALP_FLIST)
set liberty $::env(ALP_LIBERTY)

# Read the file list
set files {}
set defines {}
set fh [open $flist r]
foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line eq ""} { continue }
    if {[string match "+incdir+*" $line]} { continue }
    if {[string match "+define+*" $line]} {
        lappend defines -D [string range $line 8 end]
        continue
    }
    lappend files $line
}
close $fh

puts "synth: top $top, [llength $files] files"
yosys read_liberty -lib $liberty
yosys read_slang -D ALP_SYNTH {*}$defines -I rtl {*}$files --top $top --keep-hierarchy

# Synthesize without flattening so that every module reports its own area. Booth
# encoding of the FFE multipliers saves about a sixth of the FFE area.
puts "synth: generic synthesis"
yosys synth -top $top -booth

puts "synth: mapping to the library"
yosys dfflibmap -liberty $liberty
yosys abc -liberty $liberty
yosys opt_clean

if {[info exists ::env(ALP_NETLIST)]} {
    puts "synth: writing $::env(ALP_NETLIST)"
    yosys write_verilog -noattr $::env(ALP_NETLIST)
}

puts "synth: area per module"
yosys tee -o /dev/stdout stat -liberty $liberty
