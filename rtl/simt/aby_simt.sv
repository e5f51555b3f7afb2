// Placeholder for aby_simt: ports only, outputs tied off until the unit is built
module aby_simt
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  aby_ctx_if.unit ctx,
  aby_launch_if.sink launch,
  aby_branch_if.simt branch,
  aby_simt_if.simt sched,
  aby_redirect_if.simt redirect,
  aby_fault_if.src fault,
  aby_debug_if.simt dbg
);

  assign sched.active_mask = '0;
  assign sched.resolve_valid = '0;
  assign sched.resolve_warp = '0;
  assign sched.bar_wait = '0;
  assign sched.exit_valid = '0;
  assign sched.exit_warp = '0;
  assign redirect.valid = '0;
  assign redirect.warp = '0;
  assign redirect.pc = '0;
  assign fault.valid = '0;
  assign fault.cause = FAULT_NONE;
  assign fault.pc = '0;
  assign fault.lane = '0;
  assign fault.warp_valid = '0;
  assign fault.warp = '0;
  assign dbg.active = '0;
  assign dbg.live = '0;

endmodule
