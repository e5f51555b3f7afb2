rtl/alu/aby_alu_checker.sv
rtl/ctrl/aby_ctrl_checker.sv
rtl/div/aby_div_checker.sv
rtl/fetch/aby_fetch_checker.sv
rtl/fpu/aby_fpu_sfu_checker.sv
rtl/fpu/aby_fpu_checker.sv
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
rtl/lsu/aby_lsu_coalesce_checker.sv
rtl/lsu/aby_lsu_smem_checker.sv
rtl/lsu/aby_lsu_result_checker.sv
rtl/lsu/aby_lsu_return_checker.sv
rtl/lsu/aby_lsu_checker.sv
rtl/mrf/aby_mrf_collect_checker.sv
rtl/mrf/aby_mrf_arbiter_checker.sv
rtl/mrf/aby_mrf_debug_checker.sv
rtl/mrf/aby_mrf_dispatch_checker.sv
rtl/mrf/aby_mrf_checker.sv
rtl/mrf/aby_mrf_wq_checker.sv
rtl/mrf/aby_mrf_coherence_checker.sv
rtl/rfc/aby_rfc_checker.sv
rtl/rfc/aby_rfc_wb_buffer_checker.sv
rtl/rfc/aby_rfc_queue_checker.sv
rtl/rfc/aby_rfc_tags_checker.sv
rtl/rfc/aby_rfc_flush_checker.sv
rtl/rfc/aby_rfc_rstage_checker.sv
rtl/sched/aby_sched_checker.sv
rtl/sched/aby_sched_slots_checker.sv
rtl/sched/aby_sched_track_checker.sv
rtl/sched/aby_sched_discard_checker.sv
rtl/simt/aby_simt_checker.sv
