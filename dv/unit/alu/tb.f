rtl/common/aby_pkg.sv
rtl/common/aby_clock_gate.sv
rtl/if/aby_ctx_if.sv
rtl/if/aby_exec_if.sv
rtl/if/aby_wb_if.sv
rtl/if/aby_branch_if.sv
rtl/alu/aby_alu_lane.sv
rtl/alu/aby_alu.sv
rtl/alu/aby_alu_checker.sv
dv/unit/alu/tb_alu.sv
