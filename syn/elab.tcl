# Elaborate one build and reject latches, combinational loops and bad nets
set build $::env(BUILD)
set fh [open "rtl/aby_${build}.f"]
set files [regexp -all -inline {\S+} [read $fh]]
close $fh
yosys read_slang --ignore-assertions --top aby_sm {*}$files
yosys hierarchy -check -top aby_sm
yosys proc
yosys opt_clean
# The clock gate's latch is the only one allowed
yosys select -assert-none {*/t:$dlatch} {*/t:$adlatch} {*/t:$dlatchsr} %u %u {aby_clock_gate/*} %d
yosys flatten
yosys opt_clean
yosys check -assert
