rtl/common/aby_pkg.sv
rtl/if/aby_ctx_if.sv
rtl/if/aby_launch_if.sv
rtl/if/aby_mrfwr_if.sv
rtl/if/aby_fault_if.sv
rtl/if/aby_count_if.sv
rtl/if/aby_debug_if.sv
rtl/ctrl/aby_ctrl_launch.sv
rtl/ctrl/aby_ctrl_dispatch.sv
rtl/ctrl/aby_ctrl_fault.sv
rtl/ctrl/aby_ctrl_counters.sv
rtl/ctrl/aby_ctrl.sv
rtl/ctrl/aby_ctrl_checker.sv
dv/unit/ctrl/tb_ctrl.sv
