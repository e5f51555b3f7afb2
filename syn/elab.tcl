# Elaborate one build and reject latches, combinational loops and bad nets
set build $::env(BUILD)
set fh [open "rtl/aby_${build}.f"]
set files [regexp -all -inline {\S+} [read $fh]]
close $fh
yosys read_slang --ignore-assertions --top aby_sm {*}$files
yosys hierarchy -check -top aby_sm
yosys proc
yosys opt_clean
# The clock gate's latch is the only one allowed. The frontend inlines
# modules with interface ports, so the gate is recognised by its source file.
yosys select -assert-none {*/t:$dlatch} {*/t:$adlatch} {*/t:$dlatchsr} %u %u {*/a:src=*aby_clock_gate.sv*} %d
yosys flatten
yosys opt_clean
yosys check -assert
