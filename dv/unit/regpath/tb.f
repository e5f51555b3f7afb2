rtl/common/aby_pkg.sv
rtl/common/aby_sram_1p.sv
rtl/common/aby_clock_gate.sv
rtl/if/aby_ctx_if.sv
rtl/if/aby_launch_if.sv
rtl/if/aby_issue_if.sv
rtl/if/aby_operand_if.sv
rtl/if/aby_slot_if.sv
rtl/if/aby_exec_if.sv
rtl/if/aby_wb_if.sv
rtl/if/aby_done_if.sv
rtl/if/aby_mrfwr_if.sv
rtl/if/aby_wq_if.sv
rtl/if/aby_count_if.sv
rtl/if/aby_debug_if.sv
rtl/rfc/aby_rfc_pkg.sv
rtl/rfc/aby_rfc_slot_data.sv
rtl/rfc/aby_rfc_tags.sv
rtl/rfc/aby_rfc_flush.sv
rtl/rfc/aby_rfc_rstage.sv
rtl/rfc/aby_rfc_wstage.sv
rtl/rfc/aby_rfc_wb_buffer.sv
rtl/rfc/aby_rfc_queue.sv
rtl/rfc/aby_rfc_update.sv
rtl/rfc/aby_rfc_data.sv
rtl/rfc/aby_rfc.sv
rtl/rfc/aby_rfc_checker.sv
rtl/rfc/aby_rfc_wb_buffer_checker.sv
rtl/rfc/aby_rfc_queue_checker.sv
rtl/rfc/aby_rfc_tags_checker.sv
rtl/rfc/aby_rfc_flush_checker.sv
rtl/rfc/aby_rfc_rstage_checker.sv
rtl/mrf/aby_mrf_pkg.sv
rtl/mrf/aby_mrf_bank.sv
rtl/mrf/aby_mrf_wq.sv
rtl/mrf/aby_mrf_collect.sv
rtl/mrf/aby_mrf_arbiter.sv
rtl/mrf/aby_mrf_debug.sv
rtl/mrf/aby_mrf_dispatch.sv
rtl/mrf/aby_mrf.sv
rtl/mrf/aby_mrf_collect_checker.sv
rtl/mrf/aby_mrf_arbiter_checker.sv
rtl/mrf/aby_mrf_debug_checker.sv
rtl/mrf/aby_mrf_dispatch_checker.sv
rtl/mrf/aby_mrf_checker.sv
rtl/mrf/aby_mrf_wq_checker.sv
dv/unit/regpath/tb_regpath.sv
