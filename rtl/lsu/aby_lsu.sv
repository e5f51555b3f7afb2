// Placeholder for aby_lsu: ports only, outputs tied off until the unit is built
module aby_lsu
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  aby_ctx_if.unit ctx,
  aby_exec_if.unit exec,
  aby_wb_if.unit wb,
  aby_mrfwr_if.src mrfwr,
  aby_dmem_if.lsu dmem,
  aby_lsu_sched_if.lsu sched,
  aby_fault_if.src fault
);

  assign exec.ready = '0;
  assign wb.valid = '0;
  assign wb.warp = '0;
  assign wb.seq = '0;
  assign wb.pc = '0;
  assign wb.mask = '0;
  assign wb.rd = '0;
  assign wb.rd_en = '0;
  assign wb.rd_fp = '0;
  assign wb.wr_en = '0;
  assign wb.fma_acc = '0;
  assign wb.beat = '0;
  assign wb.last = '0;
  assign wb.data = '0;
  assign mrfwr.valid = '0;
  assign mrfwr.warp = '0;
  assign mrfwr.rd = '0;
  assign mrfwr.beat = '0;
  assign mrfwr.mask = '0;
  assign mrfwr.data = '0;
  assign mrfwr.seq = '0;
  assign dmem.req_valid = '0;
  assign dmem.req_kind = DMEM_LOAD;
  assign dmem.req_op = LSU_LB;
  assign dmem.req_warp = '0;
  assign dmem.req_tag = '0;
  assign dmem.req_line = '0;
  assign dmem.req_mask = '0;
  assign dmem.req_offset = '0;
  assign dmem.req_data = '0;
  assign dmem.req_data2 = '0;
  assign sched.check_valid = '0;
  assign sched.check_warp = '0;
  assign sched.check_fault = '0;
  assign sched.check_global = '0;
  assign sched.mark_valid = '0;
  assign sched.mark_warp = '0;
  assign sched.mark_rd = '0;
  assign fault.valid = '0;
  assign fault.cause = FAULT_NONE;
  assign fault.pc = '0;
  assign fault.lane = '0;
  assign fault.warp_valid = '0;
  assign fault.warp = '0;

endmodule
