// Gather, check latency and address-check assertions of aby_lsu_agen, bound into it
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
    input logic        accept_open,
    input logic        gathering,
    input logic        g_valid,
    input mask_t       g_mask,
    input logic        g_fence,
    input mask_t       lane_shared,
    input mask_t       lane_global,
    input logic        q_valid,
    input mask_t       q_mask,
    input logic        q_fault,
    input logic  [4:0] q_fault_lane,
    input logic  [CTAS-1:0] cta_faulted
);

  // Beats of one instruction arrive in order
  beat_t next_beat;
  warp_t beat_warp;
  seq_t  beat_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_beat <= '0;
      beat_warp <= '0;
      beat_seq  <= '0;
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

  // A first beat is taken only with room for the whole instruction, and a later beat always
  assert property (@(posedge clk) disable iff (!rst_n)
    exec_valid && exec_ready && exec_beat == '0 |-> accept_open)
  else $error("instruction accepted without a queue place");

  assert property (@(posedge clk) disable iff (!rst_n) gathering |-> exec_ready)
  else $error("second beat refused");

  // The check follows the last beat by exactly LSU_CHECK_LATENCY cycles
  logic [LSU_CHECK_LATENCY-1:0] accepted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= '0;
    end else begin
      accepted <= {accepted[LSU_CHECK_LATENCY-2:0],
                   exec_valid && exec_ready && exec_beat == beat_t'(BEATS - 1)};
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) q_valid == accepted[LSU_CHECK_LATENCY-1])
  else $error("check not reported LSU_CHECK_LATENCY cycles after acceptance");

  // Every active thread is shared or global, never both, and a fence has none
  assert property (@(posedge clk) disable iff (!rst_n)
    g_valid |-> (lane_shared & lane_global) == '0 && (lane_shared | lane_global) == (g_fence ? '0 : g_mask))
  else $error("thread classed as both shared and global, or as neither");

  // The reported lane is an active thread
  assert property (@(posedge clk) disable iff (!rst_n) q_valid && q_fault |-> q_mask[q_fault_lane])
  else $error("fault reported on an inactive thread");

  // A CTA flagged at Q gets its kill_valid within one kill per CTA slot, since
  // the control unit kills one CTA a cycle
  for (genvar c = 0; c < CTAS; c++) begin : g_flag
    int unsigned flagged_for;

    always_ff @(posedge clk) begin
      if (!rst_n || !cta_faulted[c]) begin
        flagged_for <= 0;
      end else begin
        flagged_for <= flagged_for + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) flagged_for <= CTAS + 2)
    else $error("CTA flagged as faulted without a kill");
  end

endmodule

bind aby_lsu_agen aby_lsu_agen_checker u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .exec_valid  (exec.valid),
    .exec_ready  (exec.ready),
    .exec_beat   (exec.beat),
    .exec_warp   (exec.inst.warp),
    .exec_seq    (exec.inst.seq),
    .accept_open (accept_open),
    .gathering   (gathering),
    .g_valid     (g_valid),
    .g_mask      (gather.inst.mask),
    .g_fence     (g_fence),
    .lane_shared (lane_shared),
    .lane_global (lane_global),
    .q_valid     (q_valid),
    .q_mask      (q_inst.inst.mask),
    .q_fault     (q_fault),
    .q_fault_lane(q_fault_lane),
    .cta_faulted (cta_faulted)
);
