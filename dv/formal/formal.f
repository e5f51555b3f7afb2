rtl/cfg/formal/aby_cfg_pkg.sv
rtl/common/aby_pkg.sv
rtl/common/aby_sram_1p.sv
rtl/common/aby_clock_gate.sv
rtl/if/aby_branch_if.sv
rtl/if/aby_count_if.sv
rtl/if/aby_ctx_if.sv
rtl/if/aby_debug_if.sv
rtl/if/aby_dmem_if.sv
rtl/if/aby_done_if.sv
rtl/if/aby_exec_if.sv
rtl/if/aby_fault_if.sv
rtl/if/aby_fcsr_if.sv
rtl/if/aby_ibuf_if.sv
rtl/if/aby_ifill_if.sv
rtl/if/aby_issue_if.sv
rtl/if/aby_launch_if.sv
rtl/if/aby_lsu_sched_if.sv
rtl/if/aby_mrfwr_if.sv
rtl/if/aby_operand_if.sv
rtl/if/aby_redirect_if.sv
rtl/if/aby_simt_if.sv
rtl/if/aby_slot_if.sv
rtl/if/aby_wb_if.sv
rtl/if/aby_wq_if.sv
rtl/sched/aby_sched_age.sv
rtl/sched/aby_sched_board.sv
rtl/sched/aby_sched_issue.sv
rtl/sched/aby_sched_oldest.sv
rtl/sched/aby_sched_demote.sv
rtl/sched/aby_sched_fault.sv
rtl/sched/aby_sched_membound.sv
rtl/sched/aby_sched_slots.sv
rtl/sched/aby_sched_track.sv
rtl/sched/aby_sched.sv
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
rtl/mrf/aby_mrf_pkg.sv
rtl/mrf/aby_mrf_bank.sv
rtl/mrf/aby_mrf_wq.sv
rtl/mrf/aby_mrf_collect.sv
rtl/mrf/aby_mrf_arbiter.sv
rtl/mrf/aby_mrf_debug.sv
rtl/mrf/aby_mrf_dispatch.sv
rtl/mrf/aby_mrf.sv
dv/formal/aby_sched_formal.sv
dv/formal/aby_regpath_formal.sv
dv/formal/aby_mrfpath_formal.sv
dv/formal/aby_rfcpath_formal.sv
