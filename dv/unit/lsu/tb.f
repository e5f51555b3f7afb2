rtl/common/aby_pkg.sv
rtl/common/aby_sram_1p.sv
rtl/if/aby_ctx_if.sv
rtl/if/aby_dmem_if.sv
rtl/if/aby_exec_if.sv
rtl/if/aby_wb_if.sv
rtl/if/aby_mrfwr_if.sv
rtl/if/aby_lsu_sched_if.sv
rtl/if/aby_fault_if.sv
rtl/if/aby_count_if.sv
rtl/lsu/aby_lsu_pkg.sv
rtl/lsu/aby_lsu_fifo.sv
rtl/lsu/aby_lsu_agen.sv
rtl/lsu/aby_lsu_smem.sv
rtl/lsu/aby_lsu_result.sv
rtl/lsu/aby_lsu_coalesce.sv
rtl/lsu/aby_lsu_return.sv
rtl/lsu/aby_lsu.sv
rtl/lsu/aby_lsu_fifo_checker.sv
rtl/lsu/aby_lsu_agen_checker.sv
rtl/lsu/aby_lsu_smem_checker.sv
rtl/lsu/aby_lsu_result_checker.sv
rtl/lsu/aby_lsu_coalesce_checker.sv
rtl/lsu/aby_lsu_return_checker.sv
rtl/lsu/aby_lsu_checker.sv
dv/unit/lsu/tb_lsu.sv
