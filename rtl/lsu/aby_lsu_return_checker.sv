// Tag, response-stage and completion assertions of aby_lsu_return, bound into it
module aby_lsu_return_checker
  import aby_pkg::*;
  import aby_lsu_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  alloc_valid,
    input lsu_tag_t              free_tag,
    input logic                  line_sent,
    input lsu_tag_t              sent_tag,
    input logic                  handoff_taken,
    input lsu_tag_t              handoff_tag,
    input logic                  resp_valid,
    input logic                  resp_ready,
    input logic  [LSU_TAG_W-1:0] resp_tag,
    input logic                  resp_busy,
    input logic  [ LSU_TAGS-1:0] tag_valid,
    input logic  [ LSU_TAGS-1:0] tag_sent,
    input logic  [ LSU_TAGS-1:0] tag_shared,
    input logic                  count_down,
    input logic                  stage_count_zero,
    input logic                  done_load,
    input logic                  done_valid,
    input logic                  done_ready,
    input logic                  mrfwr_valid,
    input logic                  mrfwr_ready,
    input reg_t                  mrfwr_rd,
    input warp_t                 mrfwr_warp,
    input beat_t                 mrfwr_beat,
    input logic  [    WARPS-1:0] warp_killed
);

  // Tags are allocated only when free, and every event names an allocated tag
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> !tag_valid[free_tag])
  else $error("tag allocated while in use");

  assert property (@(posedge clk) disable iff (!rst_n)
    line_sent |-> tag_valid[sent_tag] && !tag_sent[sent_tag])
  else $error("line sent for a tag that is free or already sent");

  assert property (@(posedge clk) disable iff (!rst_n)
    handoff_taken |-> tag_valid[handoff_tag] && tag_shared[handoff_tag])
  else $error("shared part handed over for a tag without one");

  assert property (@(posedge clk) disable iff (!rst_n)
    resp_valid && resp_ready |-> tag_valid[resp_tag])
  else $error("response for a tag that is not allocated");

  // Responses land only in an empty stage, and nothing is accepted in reset
  assert property (@(posedge clk) disable iff (!rst_n) resp_valid && resp_ready |-> !resp_busy)
  else $error("response accepted into a busy stage");

  assert property (@(posedge clk) !rst_n |-> !resp_ready && !handoff_taken)
  else $error("response accepted in reset");

  // A line count never goes below zero
  assert property (@(posedge clk) disable iff (!rst_n) count_down |-> !stage_count_zero)
  else $error("line count of a tag underflowed");

  // The completion register is loaded only when empty or taken
  assert property (@(posedge clk) disable iff (!rst_n) done_load |-> !done_valid || done_ready)
  else $error("completion replaced before it was taken");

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
    .free_tag        (free_tag),
    .line_sent       (line_sent),
    .sent_tag        (sent_tag),
    .handoff_taken   (handoff_taken),
    .handoff_tag     (handoff_tag),
    .resp_valid      (resp_valid),
    .resp_ready      (resp_ready),
    .resp_tag        (resp_tag),
    .resp_busy       (resp_busy),
    .tag_valid       (tag_valid),
    .tag_sent        (tag_sent),
    .tag_shared      (tag_shared),
    .count_down      (count_down),
    .stage_count_zero(tag_count[stage_tag] == '0),
    .done_load       (done_load),
    .done_valid      (done_valid),
    .done_ready      (done_ready),
    .mrfwr_valid     (mrfwr.valid),
    .mrfwr_ready     (mrfwr.ready),
    .mrfwr_rd        (mrfwr.rd),
    .mrfwr_warp      (mrfwr.warp),
    .mrfwr_beat      (mrfwr.beat),
    .warp_killed     (warp_killed)
);
