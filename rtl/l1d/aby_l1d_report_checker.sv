// Timing of the L1's registered reports, bound into aby_l1d_report
module aby_l1d_report_checker
  import aby_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             accept,
    input dmem_kind_e       req_kind,
    input logic             req_hit,
    input logic             fill_beat,
    input logic             fill_last,
    input logic             wq_pending,
    input logic             atomic_busy,
    input logic             miss_valid,
    input logic             ifill_valid,
    input logic       [1:0] ifill_beat,
    input logic             ifill_last,
    input logic             writes_pending
);

  logic [1:0] beat_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_expected <= '0;
    end else if (ifill_valid) begin
      beat_expected <= ifill_last ? '0 : ifill_beat + 1'b1;
    end
  end

  // Reset seen at the last edge, for the $past properties below
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  // A miss report follows an accepted miss by exactly one cycle
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) miss_valid == $past(
      accept && (((req_kind == DMEM_LOAD) && !req_hit) || (req_kind == DMEM_ATOMIC))
  ))
  else $error("miss report not one cycle after its request");

  // Fill beats reach fetch one cycle after the R channel, in order
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) ifill_valid == $past(fill_beat))
  else $error("instruction fill beat not one cycle after the R channel");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      ifill_valid |-> ifill_beat == beat_expected && ifill_last == $past(
      fill_last
  ))
  else $error("instruction fill beats out of order");

  // Control never sees the write path drained while it still holds a write
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $past(
      wq_pending || atomic_busy
  ) |-> writes_pending)
  else $error("pending writes not reported");

endmodule

bind aby_l1d_report aby_l1d_report_checker u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .accept        (accept),
    .req_kind      (req_kind),
    .req_hit       (req_hit),
    .fill_beat     (fill_beat),
    .fill_last     (fill_last),
    .wq_pending    (wq_pending),
    .atomic_busy   (atomic_busy),
    .miss_valid    (miss_valid),
    .ifill_valid   (ifill_valid),
    .ifill_beat    (ifill_beat),
    .ifill_last    (ifill_last),
    .writes_pending(writes_pending)
);
