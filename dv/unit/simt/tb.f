rtl/common/aby_pkg.sv
rtl/common/aby_sram_1p.sv
rtl/if/aby_ctx_if.sv
rtl/if/aby_launch_if.sv
rtl/if/aby_branch_if.sv
rtl/if/aby_simt_if.sv
rtl/if/aby_redirect_if.sv
rtl/if/aby_fault_if.sv
rtl/if/aby_debug_if.sv
rtl/simt/aby_simt_gather.sv
rtl/simt/aby_simt_barrier.sv
rtl/simt/aby_simt.sv
rtl/simt/aby_simt_checker.sv
dv/unit/simt/tb_simt.sv
