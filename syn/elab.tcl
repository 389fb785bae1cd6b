# Elaboration check of one build: no latch outside the coefficient bank, no loop,
# no undriven or multiply driven net


set build   $::env(ALP_BUILD)
set flist   $::env(ALP_FLIST)
set liberty $::env(ALP_LIBERTY)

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

puts "elab: build $build, [llength $files] files"
yosys read_liberty -lib $liberty
yosys read_slang -D ALP_SYNTH {*}$defines -I rtl {*}$files --top alp_top --keep-hierarchy
yosys hierarchy -check -top alp_top
yosys proc
yosys opt_clean

# List latches and fail on any outside the coefficient bank
set latches [split [string trim [yosys tee -q -s result.string select -list t:\$dlatch t:\$adlatch t:\$dlatchsr]] "\n"]
set bad 0
set count 0
foreach cell $latches {
    set cell [string trim $cell]
    if {$cell eq ""} { continue }
    incr count
    if {![string match "alp_coef_bank*" $cell]} {
        puts "elab: latch outside a coefficient bank: $cell"
        incr bad
    }
}
puts "elab: $count latches, $bad outside coefficient banks"

# Loops and net drivers across the flattened design
yosys flatten
yosys check -assert -noinit
if {$bad > 0} {
    error "elab: unintended latches in build $build"
}
puts "elab: build $build clean"
