rtl/common/aby_pkg.sv
rtl/common/aby_clock_gate.sv
rtl/fpu/aby_fpu_pkg.sv
rtl/fpu/aby_fpu_sfu_rom.sv
rtl/fpu/aby_fpu_sfu_lane.sv
rtl/fpu/aby_fpu_sfu.sv
rtl/fpu/aby_fpu_sfu_checker.sv
dv/unit/sfu/tb_sfu.sv
