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
    input logic  [    WARPS-1:0] warp_killed,
    input logic                  hold_take,
    input logic                  held_busy,
    input logic                  held_waiting,
    input logic                  done_held,
    input lsu_tag_t              held_tag,
    input logic                  resp_err,
    input logic                  resp_load,
    input logic                  resp_whole,
    input logic  [          5:0] resp_count,
    input lsu_tag_t              complete_tag,
    input logic                  stage_shared,
    input lsu_tag_t              stage_tag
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

  // A register write leaves beat by beat from beat 0, empty beats included,
  // because the MRF counts the write at its beat-0 row. Only a kill cuts it short.
  beat_t next_beat;
  warp_t open_warp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_beat <= '0;
      open_warp <= '0;
    end else if (mrfwr_valid && mrfwr_ready) begin
      next_beat <= (mrfwr_beat == beat_t'(BEATS - 1)) ? '0 : mrfwr_beat + 1'b1;
      open_warp <= mrfwr_warp;
    end else if (warp_killed[open_warp]) begin
      next_beat <= '0;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) mrfwr_valid |-> mrfwr_beat == next_beat)
  else $error("MRF write of beat %0d where beat %0d was due", mrfwr_beat, next_beat);

  // A held result is a clean load that owes exactly this one line, and it
  // is taken only into a free register
  assert property (@(posedge clk) disable iff (!rst_n)
    hold_take |-> !held_busy && resp_load && !resp_err && resp_whole && tag_sent[resp_tag]
      && resp_count == 6'd1)
  else $error("held result taken for a load that does not qualify");

  // The register is busy from capture until its completion leaves, and that
  // completion is the only one that carries its data
  assert property (@(posedge clk) disable iff (!rst_n)
    held_busy |-> held_waiting != done_held)
  else $error("held result lost or completed twice");

  assert property (@(posedge clk) disable iff (!rst_n)
    !held_busy |-> !held_waiting && !done_held)
  else $error("held completion without a held result");

  assert property (@(posedge clk) disable iff (!rst_n)
    held_waiting |-> tag_valid[held_tag] && !tag_shared[held_tag])
  else $error("held result of a tag that is not open");

  // A completion never passes its data in the response stage
  assert property (@(posedge clk) disable iff (!rst_n)
    done_load |-> !(resp_busy && !stage_shared && stage_tag == complete_tag))
  else $error("completion loaded while its data is still in the response stage");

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
    .stage_count_zero(tag_count[down_tag] == '0),
    .done_load       (done_load),
    .done_valid      (done_valid),
    .done_ready      (done_ready),
    .mrfwr_valid     (mrfwr.valid),
    .mrfwr_ready     (mrfwr.ready),
    .mrfwr_rd        (mrfwr.rd),
    .mrfwr_warp      (mrfwr.warp),
    .mrfwr_beat      (mrfwr.beat),
    .warp_killed     (warp_killed),
    .hold_take       (hold_take),
    .held_busy       (held_busy),
    .held_waiting    (held_waiting),
    .done_held       (done_held),
    .held_tag        (held_tag),
    .resp_err        (resp_err),
    .resp_load       (aby_lsu_pkg::is_load_op(tag_op[resp_tag])),
    .resp_whole      (resp_mask == tag_done[resp_tag].mask && tag_done[resp_tag].rd_en),
    .resp_count      (tag_count[resp_tag]),
    .complete_tag    (complete_tag),
    .stage_shared    (stage_shared),
    .stage_tag       (stage_tag)
);
