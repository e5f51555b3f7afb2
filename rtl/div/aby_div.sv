// Placeholder for aby_div: ports only, outputs tied off until the unit is built
module aby_div
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  aby_exec_if.unit exec,
  aby_wb_if.unit wb,
  aby_fcsr_if.user fcsr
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
  assign fcsr.frm_warp = '0;
  assign fcsr.flags_valid = '0;
  assign fcsr.flags_warp = '0;
  assign fcsr.flags_beat = '0;
  assign fcsr.flags_mask = '0;
  assign fcsr.flags = '0;

endmodule
