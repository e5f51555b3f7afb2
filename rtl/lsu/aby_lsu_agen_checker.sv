// Gather and address-check assertions of aby_lsu_agen, bound into it
module aby_lsu_agen_checker
  import aby_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        exec_valid,
    input logic        exec_ready,
    input beat_t       exec_beat,
    input warp_t       exec_warp,
    input seq_t        exec_seq,
    input logic        gathered,
    input logic        take,
    input mask_t       cur_mask,
    input logic        cur_fence,
    input mask_t       lane_shared,
    input mask_t       lane_global,
    input logic        check_fault,
    input logic  [4:0] fault_lane
);

  // Beats of one instruction arrive in order
  beat_t next_beat;
  warp_t beat_warp;
  seq_t  beat_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_beat <= '0;
    end else if (exec_valid && exec_ready) begin
      next_beat <= (exec_beat == beat_t'(BEATS - 1)) ? '0 : exec_beat + 1'b1;
      beat_warp <= exec_warp;
      beat_seq  <= exec_seq;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    exec_valid && exec_ready |-> exec_beat == next_beat)
  else $error("beat out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
    exec_valid && exec_ready && exec_beat != '0 |-> exec_warp == beat_warp && exec_seq == beat_seq)
  else $error("beats of two instructions interleaved");

  // Hand-over only of a complete instruction
  assert property (@(posedge clk) disable iff (!rst_n) take |-> gathered)
  else $error("instruction taken before all beats arrived");

  // Every active thread is shared or global, never both, and a fence has none
  assert property (@(posedge clk) disable iff (!rst_n)
    (lane_shared & lane_global) == '0 && (lane_shared | lane_global) == (cur_fence ? '0 : cur_mask))
  else $error("thread classed as both shared and global, or as neither");

  // The reported lane is an active thread
  assert property (@(posedge clk) disable iff (!rst_n) check_fault |-> cur_mask[fault_lane])
  else $error("fault reported on an inactive thread");

endmodule

bind aby_lsu_agen aby_lsu_agen_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .exec_valid (exec.valid),
    .exec_ready (exec.ready),
    .exec_beat  (exec.beat),
    .exec_warp  (exec.inst.warp),
    .exec_seq   (exec.inst.seq),
    .gathered   (gathered),
    .take       (take),
    .cur_mask   (cur.inst.mask),
    .cur_fence  (cur_fence),
    .lane_shared(lane_shared),
    .lane_global(lane_global),
    .check_fault(check_fault),
    .fault_lane (fault_lane)
);
