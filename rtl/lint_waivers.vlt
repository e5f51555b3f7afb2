`verilator_config

// The clock gate's simulation model is a latch by design
lint_off -rule LATCH -file "*rtl/common/aby_clock_gate.sv"

// The package lists whole encodings and both builds' sizes, and no single
// build or unit uses every constant
lint_off -rule UNUSEDPARAM -file "*rtl/common/aby_pkg.sv"

// Interfaces carry whole records (kernel parameters, issue bundles, tags), and
// each consumer reads only the fields it needs
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/*.sv"

// The operand handshake looks circular to Verilator because it treats the
// issue lanes as one vector; make elab checks the same logic bit by bit and
// finds no combinational loop
lint_off -rule UNOPTFLAT -file "*rtl/if/aby_operand_if.sv"

// The FP lanes' ready depends on whether the offered beat is an SFU beat. The
// register path picks the beat and reads the ready in one block, which looks
// circular to the linter; make elab checks it bit by bit and finds no loop
lint_off -rule UNOPTFLAT -file "*rtl/if/aby_exec_if.sv" -match "*exec_fpu.ready*"

// Load-store queue entries are whole records, and each stage reads only the
// fields it needs; the shared queue has no use for the entry behind its head
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/aby_lsu_smem.sv" -match "*'head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/aby_lsu_result.sv" -match "*'alloc_entry'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/aby_lsu_coalesce.sv" -match "*'source'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/aby_lsu_coalesce.sv" -match "*'head'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/lsu/aby_lsu.sv" -match "*'shared_second'*"

// The FP-lane loop and the operand handshake, reported from the MRF's side. A
// dispatch register is free to R2 in its release cycle, so the unit ready
// reaches operand.ready; make elab checks it bit by bit and finds no loop
lint_off -rule UNOPTFLAT -file "*rtl/mrf/aby_mrf.sv" -match "*'aby_sm.u_mrf.unit_ready'*"
lint_off -rule UNOPTFLAT -file "*rtl/mrf/aby_mrf.sv" -match "*'aby_sm.u_mrf.hold_release'*"
