// Placeholder for aby_rfc: ports only, outputs tied off until the unit is built
module aby_rfc
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  aby_ctx_if.unit ctx,
  aby_issue_if.dst issue,
  aby_operand_if.src operand,
  aby_slot_if.rfc slot,
  aby_wb_if.wb wb_alu,
  aby_wb_if.wb wb_fpu,
  aby_wb_if.wb wb_div,
  aby_wb_if.wb wb_lsu,
  aby_done_if.wb done,
  aby_mrfwr_if.src mrfwr0,
  aby_mrfwr_if.src mrfwr1,
  aby_count_if.rfc count
);

  assign issue.ready = '0;
  assign operand.valid = '0;
  assign operand.inst = '0;
  assign operand.hit = '0;
  assign operand.data = '0;
  assign slot.flush_ready = '0;
  assign slot.flush_done = '0;
  assign slot.flush_done_slot = '0;
  assign wb_alu.ready = '0;
  assign wb_fpu.ready = '0;
  assign wb_div.ready = '0;
  assign wb_lsu.ready = '0;
  assign done.valid = '0;
  assign done.warp = '0;
  assign done.rd = '0;
  assign done.rd_en = '0;
  assign mrfwr0.valid = '0;
  assign mrfwr0.warp = '0;
  assign mrfwr0.rd = '0;
  assign mrfwr0.beat = '0;
  assign mrfwr0.mask = '0;
  assign mrfwr0.data = '0;
  assign mrfwr0.seq = '0;
  assign mrfwr1.valid = '0;
  assign mrfwr1.warp = '0;
  assign mrfwr1.rd = '0;
  assign mrfwr1.beat = '0;
  assign mrfwr1.mask = '0;
  assign mrfwr1.data = '0;
  assign mrfwr1.seq = '0;
  assign count.rfc_hits = '0;
  assign count.rfc_misses = '0;
  assign count.elided = '0;

endmodule
