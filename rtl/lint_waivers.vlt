`verilator_config
// The clock gate's simulation model is a latch by design
lint_off -rule LATCH -file "*/rtl/common/aby_clock_gate.sv"
