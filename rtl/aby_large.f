rtl/cfg/large/aby_cfg_pkg.sv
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
rtl/ctrl/aby_ctrl_counters.sv
rtl/ctrl/aby_ctrl_dispatch.sv
rtl/ctrl/aby_ctrl_fault.sv
rtl/ctrl/aby_ctrl_launch.sv
rtl/ctrl/aby_ctrl.sv
rtl/fetch/aby_fetch_arbiter.sv
rtl/fetch/aby_fetch_decode.sv
rtl/fetch/aby_fetch_ibuf.sv
rtl/fetch/aby_fetch_icache.sv
rtl/fetch/aby_fetch.sv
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
rtl/simt/aby_simt_barrier.sv
rtl/simt/aby_simt_gather.sv
rtl/simt/aby_simt.sv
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
rtl/alu/aby_alu_lane.sv
rtl/alu/aby_alu.sv
rtl/fpu/aby_fpu_pkg.sv
rtl/fpu/aby_fpu_fcsr.sv
rtl/fpu/aby_fpu_fma.sv
rtl/fpu/aby_fpu_lane.sv
rtl/fpu/aby_fpu_misc.sv
rtl/fpu/aby_fpu_sfu.sv
rtl/fpu/aby_fpu_sfu_lane.sv
rtl/fpu/aby_fpu_sfu_rom.sv
rtl/fpu/aby_fpu.sv
rtl/div/aby_div_lane.sv
rtl/div/aby_div_round.sv
rtl/div/aby_div.sv
rtl/lsu/aby_lsu_pkg.sv
rtl/lsu/aby_lsu_fifo.sv
rtl/lsu/aby_lsu_agen.sv
rtl/lsu/aby_lsu_coalesce.sv
rtl/lsu/aby_lsu_smem.sv
rtl/lsu/aby_lsu_result.sv
rtl/lsu/aby_lsu_return.sv
rtl/lsu/aby_lsu.sv
rtl/l1d/aby_l1d_atomic.sv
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
rtl/l1d/aby_l1d.sv
rtl/top/aby_sm.sv
