# Netlist for Verilator and Icarus with every standard cell replaced by its logic.
# Verilator inlines cell instances in time that grows with the square of their
# number in one module (about 9 s for 6,000 cells), so a netlist of a few
# hundred thousand cells would not build. Icarus needs about 40% less memory
# for the expanded cells than for the platform's cell models. Combinational cells take their
# function from the Liberty files that synthesis and timing use, and flops,
# latches and clock gates come from aby_gate_cells.v. The design hierarchy and
# the fakeram macros are kept.
set liberty_dir $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach group {AO_RVT_TT_nldm_211120 OA_RVT_TT_nldm_211120 SIMPLE_RVT_TT_nldm_211120
               INVBUF_RVT_TT_nldm_220122} {
  yosys read_liberty -ignore_miss_func $liberty_dir/asap7sc7p5t_$group.lib.gz
}
yosys read_verilog dv/gate/aby_gate_cells.v
yosys read_verilog -lib dv/gate/fakeram7_256x32.v
yosys read_verilog $::env(NETLIST)
yosys hierarchy -check -top $::env(TOP)
yosys proc

# Only the library cells are flattened, because the netlist marks its own
# modules keep_hierarchy
yosys flatten
yosys opt_clean -purge
yosys select -assert-none {*/t:*_ASAP7_75t_R}
yosys write_verilog -noattr $::env(OUTPUT)
