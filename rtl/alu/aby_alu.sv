// Placeholder for aby_alu: ports only, outputs tied off until the unit is built
module aby_alu
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  aby_ctx_if.unit ctx,
  aby_exec_if.unit exec,
  aby_wb_if.unit wb,
  aby_branch_if.alu branch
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
  assign branch.valid = '0;
  assign branch.warp = '0;
  assign branch.op = ALU_ADD;
  assign branch.pc = '0;
  assign branch.imm = '0;
  assign branch.mask = '0;
  assign branch.beat = '0;
  assign branch.taken = '0;
  assign branch.target = '0;

endmodule
