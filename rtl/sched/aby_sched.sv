// Placeholder for aby_sched: ports only, outputs tied off until the unit is built
module aby_sched
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  aby_ctx_if.unit ctx,
  aby_launch_if.sched launch,
  aby_ibuf_if.sched ibuf,
  aby_simt_if.sched simt,
  aby_issue_if.src issue,
  aby_done_if.sched done,
  aby_slot_if.sched slot,
  aby_lsu_sched_if.sched lsu,
  aby_wq_if.sched wq,
  aby_fault_if.src fault,
  aby_count_if.sched count,
  aby_debug_if.sched dbg
);

  assign launch.done_valid = '0;
  assign launch.done_warp = '0;
  assign ibuf.pop_valid = '0;
  assign ibuf.pop_warp = '0;
  assign ibuf.active = '0;
  assign issue.valid = '0;
  assign issue.inst = '0;
  assign slot.assign_valid = '0;
  assign slot.assign_slot = '0;
  assign slot.assign_warp = '0;
  assign slot.flush_valid = '0;
  assign slot.flush_slot = '0;
  assign slot.flush_drop = '0;
  assign fault.valid = '0;
  assign fault.cause = FAULT_NONE;
  assign fault.pc = '0;
  assign fault.lane = '0;
  assign fault.warp_valid = '0;
  assign fault.warp = '0;
  assign count.issue_used = '0;
  assign count.issue_idle = '0;
  assign count.demotion = '0;
  assign dbg.halted = '0;

endmodule
