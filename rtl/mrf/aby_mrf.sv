// Placeholder for aby_mrf: ports only, outputs tied off until the unit is built
module aby_mrf
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  aby_ctx_if.unit ctx,
  aby_launch_if.sink launch,
  aby_operand_if.dst operand,
  aby_exec_if.src exec_alu,
  aby_exec_if.src exec_fpu,
  aby_exec_if.src exec_div,
  aby_exec_if.src exec_lsu,
  aby_mrfwr_if.dst wr_rfc0,
  aby_mrfwr_if.dst wr_rfc1,
  aby_mrfwr_if.dst wr_lsu,
  aby_mrfwr_if.dst wr_ctrl,
  aby_wq_if.mrf wq,
  aby_count_if.mrf count,
  aby_debug_if.mrf dbg
);

  assign operand.ready = '0;
  assign exec_alu.valid = '0;
  assign exec_alu.inst = '0;
  assign exec_alu.beat = '0;
  assign exec_alu.a = '0;
  assign exec_alu.b = '0;
  assign exec_alu.c = '0;
  assign exec_fpu.valid = '0;
  assign exec_fpu.inst = '0;
  assign exec_fpu.beat = '0;
  assign exec_fpu.a = '0;
  assign exec_fpu.b = '0;
  assign exec_fpu.c = '0;
  assign exec_div.valid = '0;
  assign exec_div.inst = '0;
  assign exec_div.beat = '0;
  assign exec_div.a = '0;
  assign exec_div.b = '0;
  assign exec_div.c = '0;
  assign exec_lsu.valid = '0;
  assign exec_lsu.inst = '0;
  assign exec_lsu.beat = '0;
  assign exec_lsu.a = '0;
  assign exec_lsu.b = '0;
  assign exec_lsu.c = '0;
  assign wr_rfc0.ready = '0;
  assign wr_rfc1.ready = '0;
  assign wr_lsu.ready = '0;
  assign wr_ctrl.ready = '0;
  assign wq.busy = '0;
  assign count.mrf_reads = '0;
  assign count.mrf_writes = '0;
  assign count.bank_conflicts = '0;
  assign dbg.rd_valid = '0;
  assign dbg.rd_data = '0;

endmodule
