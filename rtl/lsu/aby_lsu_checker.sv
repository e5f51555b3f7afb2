// Sequencing and write-back assertions of aby_lsu, bound into it
module aby_lsu_checker
  import aby_pkg::*;
(
    input logic  clk,
    input logic  rst_n,
    input logic  start_access,
    input logic  smem_idle,
    input logic  coalesce_idle,
    input logic  check_fault,
    input logic  needs_tag,
    input logic  has_shared,
    input logic  handoff_valid,
    input logic  wb_valid,
    input logic  wb_ready,
    input warp_t wb_warp,
    input seq_t  wb_seq,
    input beat_t wb_beat,
    input reg_t  wb_rd,
    input logic  wb_last,
    input logic  wb_wr_en,
    input logic  cur_killed,
    input logic  wb_pick_done
);

  // Accesses start only on idle engines and never for a faulting instruction
  assert property (@(posedge clk) disable iff (!rst_n)
    start_access |-> smem_idle && coalesce_idle && !check_fault)
  else $error("access started on a busy engine or a faulting instruction");

  // Only a tagged instruction with shared threads hands them to the return path
  assert property (@(posedge clk) disable iff (!rst_n) handoff_valid |-> needs_tag && has_shared)
  else $error("shared hand-off of an untagged instruction");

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

  // A killed warp's shared results are never written
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid && wb_wr_en && !wb_pick_done |-> !cur_killed)
  else $error("shared result of a killed warp written back");

endmodule

bind aby_lsu aby_lsu_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_access (start_access),
    .smem_idle    (smem_idle),
    .coalesce_idle(coalesce_idle),
    .check_fault  (check_fault),
    .needs_tag    (needs_tag),
    .has_shared   (has_shared),
    .handoff_valid(state == CUR_HANDOFF),
    .wb_valid     (wb.valid),
    .wb_ready     (wb.ready),
    .wb_warp      (wb.warp),
    .wb_seq       (wb.seq),
    .wb_beat      (wb.beat),
    .wb_rd        (wb.rd),
    .wb_last      (wb.last),
    .wb_wr_en     (wb.wr_en),
    .cur_killed   (ctx.warp_killed[cur.inst.warp]),
    .wb_pick_done (wb_pick_done)
);
