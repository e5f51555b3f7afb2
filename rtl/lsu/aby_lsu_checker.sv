// Routing, write-back and completion assertions of aby_lsu, bound into it
module aby_lsu_checker
  import aby_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  q_valid,
    input logic  q_fault,
    input logic  q_killed,
    input logic  to_shared,
    input logic  to_global,
    input logic  check_long,
    input logic  out_valid,
    input logic  out_to_return,
    input logic  handoff_taken,
    input logic  wb_valid,
    input logic  wb_ready,
    input warp_t wb_warp,
    input seq_t  wb_seq,
    input beat_t wb_beat,
    input reg_t  wb_rd,
    input logic  wb_last,
    input logic  wb_wr_en,
    input logic  wb_killed,
    input logic  done_long,
    input logic  wb_long_done,
    input logic  pick_global,
    input logic  done_held,
    input logic  done_rd_en,
    input logic  wb_global_load,
    input beat_t global_beat,
    input logic  wb_rd_en,
    input logic  bus_error,
    input logic  fault_pending
);

  // Every checked instruction goes somewhere, and a faulting or killed one only completes
  assert property (@(posedge clk) disable iff (!rst_n) q_valid |-> to_shared || to_global)
  else $error("checked instruction routed nowhere");

  assert property (@(posedge clk) disable iff (!rst_n) q_valid && (q_fault || q_killed) |-> !to_global)
  else $error("faulting or killed instruction sent to the coalescer");

  // A tagged instruction writes no register through write-back
  assert property (@(posedge clk) disable iff (!rst_n) q_valid && to_global |-> check_long)
  else $error("tagged instruction reported as short");

  // Only entries bound for the return path are handed over
  assert property (@(posedge clk) disable iff (!rst_n) handoff_taken |-> out_valid && out_to_return)
  else $error("hand-over of an entry bound for write-back");

  // Write-back payload held while not ready
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid && !wb_ready |=> wb_valid && $stable(
      wb_warp
  ) && $stable(
      wb_seq
  ) && $stable(
      wb_beat
  ) && $stable(
      wb_rd
  ) && $stable(
      wb_last
  ))
  else $error("write-back changed before ready");

  // A killed warp's results are never written, and done_long comes only with a completion
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_wr_en |-> !wb_killed)
  else $error("shared result of a killed warp written back");

  // Long-latency completions handed to write-back and not yet reported back
  logic [2:0] long_owed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      long_owed <= '0;
    end else begin
      long_owed <= long_owed + 3'(wb_valid && wb_ready && wb_last && wb_long_done) - 3'(done_long);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) done_long |-> long_owed != '0)
  else $error("done_long without a completion");

  assert property (@(posedge clk) disable iff (!rst_n)
    pick_global && !done_held && wb_ready |-> wb_last && !wb_wr_en)
  else $error("tagged completion carries data");

  // A held global result writes its data unless its warp is killed, marks
  // every beat as global-load data, and keeps write-back until its last beat
  assert property (@(posedge clk) disable iff (!rst_n)
    pick_global && done_held |-> wb_valid && wb_global_load && wb_wr_en == (done_rd_en && !wb_killed))
  else $error("held global result without its data");

  // Nothing is written to x0, whose warp register holds the thread indices
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_wr_en |-> wb_rd_en)
  else $error("write-back enabled without a destination");

  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && wb_global_load |-> pick_global && done_held)
  else $error("global-load data on write-back without a held result");

  assert property (@(posedge clk) disable iff (!rst_n) global_beat != '0 |-> pick_global && done_held)
  else $error("held global result interrupted between beats");

  // A new bus error may replace the pending one only in the cycle the pending
  // one is reported, when no check fault holds the port
  assert property (@(posedge clk) disable iff (!rst_n) bus_error && fault_pending |-> !(q_valid && q_fault))
  else $error("bus error overwritten before it was reported");

endmodule

bind aby_lsu aby_lsu_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .q_valid       (q_valid),
    .q_fault       (q_fault),
    .q_killed      (q_killed),
    .to_shared     (to_shared),
    .to_global     (to_global),
    .check_long    (q_long),
    .out_valid     (out_valid),
    .out_to_return (out_to_return),
    .handoff_taken (handoff_taken),
    .wb_valid      (wb.valid),
    .wb_ready      (wb.ready),
    .wb_warp       (wb.warp),
    .wb_seq        (wb.seq),
    .wb_beat       (wb.beat),
    .wb_rd         (wb.rd),
    .wb_last       (wb.last),
    .wb_wr_en      (wb.wr_en),
    .wb_killed     (ctx.warp_killed[wb.warp]),
    .done_long     (sched.done_long),
    .wb_long_done  (wb.long_done),
    .pick_global   (pick_global),
    .done_held     (done_held),
    .done_rd_en    (done_head.rd_en),
    .wb_global_load(wb.global_load),
    .global_beat   (global_beat),
    .wb_rd_en      (wb.rd_en),
    .bus_error     (bus_error),
    .fault_pending (bus_fault_pending)
);
