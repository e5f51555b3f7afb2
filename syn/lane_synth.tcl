# Map one FP lane module to ASAP7 RVT slow-corner cells
set top $::env(TOP)
set out $::env(OUT_DIR)
set libs [split $::env(LIBS)]
set dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

yosys read_slang --ignore-assertions --top $top {*}[split $::env(SOURCES)]
yosys hierarchy -check -top $top
yosys synth -top $top -flatten -noabc

# Name each flop after the register it holds, so stages can be told apart
yosys rename -wire {t:$_*DFF*}

set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

yosys dfflibmap {*}$lib_args {*}$dont_use_args
yosys opt_clean
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
set script $::env(FLOW_HOME)/scripts/abc_$::env(ABC_MODE).script
yosys abc -D 2500 -script $script -constr $out/abc.constr {*}$lib_args {*}$dont_use_args
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys splitnets -ports
yosys opt_clean -purge
yosys autoname
yosys tee -o $out/cells.rpt stat {*}$lib_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
