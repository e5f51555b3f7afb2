rtl/common/aby_pkg.sv
rtl/common/aby_sram_1p.sv
rtl/if/aby_ctx_if.sv
rtl/if/aby_dmem_if.sv
rtl/if/aby_ifill_if.sv
rtl/if/aby_count_if.sv
rtl/if/aby_fault_if.sv
rtl/if/aby_exec_if.sv
rtl/if/aby_wb_if.sv
rtl/if/aby_mrfwr_if.sv
rtl/if/aby_lsu_sched_if.sv
rtl/l1d/aby_l1d_data.sv
rtl/l1d/aby_l1d_array.sv
rtl/l1d/aby_l1d_fill.sv
rtl/l1d/aby_l1d_intake.sv
rtl/l1d/aby_l1d_accept.sv
rtl/l1d/aby_l1d_mshr.sv
rtl/l1d/aby_l1d_report.sv
rtl/l1d/aby_l1d_reader.sv
rtl/l1d/aby_l1d_store_line.sv
rtl/l1d/aby_l1d_wq.sv
rtl/l1d/aby_l1d_atomic.sv
rtl/l1d/aby_l1d.sv
rtl/lsu/aby_lsu_pkg.sv
rtl/lsu/aby_lsu_fifo.sv
rtl/lsu/aby_lsu_agen.sv
rtl/lsu/aby_lsu_smem.sv
rtl/lsu/aby_lsu_result.sv
rtl/lsu/aby_lsu_coalesce.sv
rtl/lsu/aby_lsu_return.sv
rtl/lsu/aby_lsu.sv
rtl/l1d/aby_l1d_checker.sv
rtl/l1d/aby_l1d_atomic_checker.sv
rtl/l1d/aby_l1d_fill_checker.sv
rtl/l1d/aby_l1d_mshr_checker.sv
rtl/l1d/aby_l1d_reader_checker.sv
rtl/l1d/aby_l1d_wq_checker.sv
rtl/l1d/aby_l1d_report_checker.sv
rtl/l1d/aby_l1d_intake_checker.sv
rtl/lsu/aby_lsu_fifo_checker.sv
rtl/lsu/aby_lsu_agen_checker.sv
rtl/lsu/aby_lsu_smem_checker.sv
rtl/lsu/aby_lsu_result_checker.sv
rtl/lsu/aby_lsu_coalesce_checker.sv
rtl/lsu/aby_lsu_return_checker.sv
rtl/lsu/aby_lsu_checker.sv
dv/unit/l1d/tb_l1d.sv
