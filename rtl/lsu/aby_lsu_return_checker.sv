// Tag, response-stage and completion-queue assertions of aby_lsu_return, bound into it
module aby_lsu_return_checker
  import aby_pkg::*;
  import aby_lsu_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc_valid,
    input logic                  free_found,
    input logic                  resp_valid,
    input logic                  resp_ready,
    input logic  [LSU_TAG_W-1:0] resp_tag,
    input logic                  resp_busy,
    input logic  [ LSU_TAGS-1:0] tag_valid,
    input logic                  finish,
    input logic                  stage_count_zero,
    input logic                  done_push,
    input logic                  done_full,
    input logic                  mrfwr_valid,
    input logic                  mrfwr_ready,
    input reg_t                  mrfwr_rd,
    input warp_t                 mrfwr_warp,
    input beat_t                 mrfwr_beat,
    input logic  [    WARPS-1:0] warp_killed
);

  // Tags are allocated only when free, and responses name an allocated tag
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_found)
  else $error("tag allocated with none free");

  assert property (@(posedge clk) disable iff (!rst_n)
    resp_valid && resp_ready |-> tag_valid[resp_tag])
  else $error("response for a tag that is not allocated");

  // Responses land only in an empty stage, and nothing is accepted in reset
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid && resp_ready |-> !resp_busy)
  else $error("response accepted into a busy stage");

  assert property (@(posedge clk) !rst_n |-> !resp_ready)
  else $error("response accepted in reset");

  // A line count never goes below zero
  assert property (@(posedge clk) disable iff (!rst_n) finish |-> !stage_count_zero)
  else $error("line count of a tag underflowed");

  // The completion queue never overflows
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> !done_full)
  else $error("completion queue overflow");

  // MRF writes hold while not ready unless their warp is killed meanwhile,
  // and a killed warp never writes
  assert property (@(posedge clk) disable iff (!rst_n)
    mrfwr_valid && !mrfwr_ready |=> warp_killed[mrfwr_warp] || mrfwr_valid && $stable(
      mrfwr_rd
  ) && $stable(
      mrfwr_warp
  ) && $stable(
      mrfwr_beat
  ))
  else $error("MRF write changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n) mrfwr_valid |-> !warp_killed[mrfwr_warp])
  else $error("result of a killed warp written to the MRF");

endmodule

bind aby_lsu_return aby_lsu_return_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .alloc_valid     (alloc_valid),
    .free_found      (free_found),
    .resp_valid      (resp_valid),
    .resp_ready      (resp_ready),
    .resp_tag        (resp_tag),
    .resp_busy       (resp_busy),
    .tag_valid       (tag_valid),
    .finish          (finish),
    .stage_count_zero(tag_count[stage_tag] == '0),
    .done_push       (done_push),
    .done_full       (done_full),
    .mrfwr_valid     (mrfwr.valid),
    .mrfwr_ready     (mrfwr.ready),
    .mrfwr_rd        (mrfwr.rd),
    .mrfwr_warp      (mrfwr.warp),
    .mrfwr_beat      (mrfwr.beat),
    .warp_killed     (warp_killed)
);
