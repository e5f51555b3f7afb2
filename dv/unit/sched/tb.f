rtl/common/aby_pkg.sv
rtl/if/aby_ctx_if.sv
rtl/if/aby_launch_if.sv
rtl/if/aby_ibuf_if.sv
rtl/if/aby_simt_if.sv
rtl/if/aby_issue_if.sv
rtl/if/aby_done_if.sv
rtl/if/aby_slot_if.sv
rtl/if/aby_lsu_sched_if.sv
rtl/if/aby_wq_if.sv
rtl/if/aby_fault_if.sv
rtl/if/aby_count_if.sv
rtl/if/aby_debug_if.sv
rtl/sched/aby_sched_age.sv
rtl/sched/aby_sched_oldest.sv
rtl/sched/aby_sched_board.sv
rtl/sched/aby_sched_issue.sv
rtl/sched/aby_sched_demote.sv
rtl/sched/aby_sched_fault.sv
rtl/sched/aby_sched_membound.sv
rtl/sched/aby_sched_slots.sv
rtl/sched/aby_sched_track.sv
rtl/sched/aby_sched.sv
rtl/sched/aby_sched_checker.sv
rtl/sched/aby_sched_slots_checker.sv
rtl/sched/aby_sched_track_checker.sv
dv/unit/sched/tb_sched.sv
