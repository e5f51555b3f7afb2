dv/unit/fpu/fpu.vlt
rtl/common/aby_pkg.sv
rtl/common/aby_clock_gate.sv
rtl/if/aby_launch_if.sv
rtl/if/aby_exec_if.sv
rtl/if/aby_wb_if.sv
rtl/if/aby_fcsr_if.sv
rtl/fpu/aby_fpu_pkg.sv
rtl/fpu/aby_fpu_fma.sv
rtl/fpu/aby_fpu_misc.sv
rtl/fpu/aby_fpu_lane.sv
rtl/fpu/aby_fpu_fcsr.sv
rtl/fpu/aby_fpu_sfu_rom.sv
rtl/fpu/aby_fpu_sfu_lane.sv
rtl/fpu/aby_fpu_sfu.sv
rtl/fpu/aby_fpu.sv
rtl/fpu/aby_fpu_sfu_checker.sv
rtl/fpu/aby_fpu_checker.sv
dv/unit/fpu/tb_fpu.sv
