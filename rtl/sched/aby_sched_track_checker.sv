// In-flight counts and stop flags of aby_sched_track, bound into it
module aby_sched_track_checker
  import aby_pkg::*;
#(
    parameter int unsigned COUNT_W = 7,
    parameter int unsigned DONE_PORTS = 4,
    parameter int unsigned DONE_LSU = 3
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic  [     WARPS-1:0]              launch_hit,
    input logic  [DONE_PORTS-1:0]              done_valid,
    input warp_t [DONE_PORTS-1:0]              done_warp,
    input logic                                check_valid,
    input warp_t                               check_warp,
    input logic                                check_long,
    input logic                                check_fault,
    input logic                                done_long,
    input warp_t                               done_long_warp,
    input logic  [     WARPS-1:0][COUNT_W-1:0] inflight,
    input logic  [     WARPS-1:0][COUNT_W-1:0] lsu_inflight,
    input logic  [     WARPS-1:0][COUNT_W-1:0] long_inflight,
    input logic  [     WARPS-1:0]              stopped
);

  // The properties use module-level vectors only, because Verilator 5.052
  // evaluated a |=> property of one generate instance on the nets of another
  logic [WARPS-1:0] lsu_done_q;
  logic [WARPS-1:0] long_check;
  logic [WARPS-1:0] long_report;
  logic [WARPS-1:0] check_stop;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      long_check[w]  = check_valid && check_long && check_warp == warp_t'(w);
      long_report[w] = done_long && done_long_warp == warp_t'(w);
      check_stop[w]  = check_valid && check_fault && check_warp == warp_t'(w);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lsu_done_q <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        lsu_done_q[w] <= done_valid[DONE_LSU] && done_warp[DONE_LSU] == warp_t'(w);
      end
    end
  end

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    // A long report may trail its completion on done by one cycle, never more
    assert property (@(posedge clk) disable iff (!rst_n)
      long_inflight[w] <= inflight[w] + COUNT_W'(lsu_done_q[w]))
    else
      $error("sched: warp %0d long-latency report trails its completion by more than a cycle", w);

    assert property (@(posedge clk) disable iff (!rst_n) inflight[w] != '1)
    else $error("sched: warp %0d in-flight count overflow", w);

    // Long-latency reports match earlier checks of the same warp and a
    // load-store instruction that is in flight or completed in the last cycle
    assert property (@(posedge clk) disable iff (!rst_n)
      long_report[w] && !long_check[w] |-> long_inflight[w] != '0)
    else $error("sched: long-latency completion of warp %0d that was never checked as long", w);

    assert property (@(posedge clk) disable iff (!rst_n)
      long_report[w] |-> lsu_inflight[w] != '0 || lsu_done_q[w])
    else $error("sched: long-latency report of warp %0d without a load-store completion", w);

    // The RFC drops a stopped warp's results from the cycle after its
    // faulting check until the slot is launched again
    assert property (@(posedge clk) disable iff (!rst_n) check_stop[w] |=> stopped[w])
    else $error("sched: warp %0d results are not discarded after its faulting check", w);

    assert property (@(posedge clk) disable iff (!rst_n) stopped[w] && !launch_hit[w] |=> stopped[w])
    else $error("sched: warp %0d stopped discarding before its slot was launched again", w);
  end

  // Completion of an instruction that was issued
  for (genvar p = 0; p < DONE_PORTS; p++) begin : g_done
    assert property (@(posedge clk) disable iff (!rst_n)
      done_valid[p] |-> inflight[done_warp[p]] != '0)
    else $error("sched: completion for warp %0d with nothing in flight", done_warp[p]);
  end

endmodule

`ifndef SYNTHESIS
bind aby_sched_track aby_sched_track_checker #(
    .COUNT_W   (COUNT_W),
    .DONE_PORTS(DONE_PORTS),
    .DONE_LSU  (DONE_LSU)
) u_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .launch_hit    (launch_hit),
    .done_valid    (done.valid),
    .done_warp     (done.warp),
    .check_valid   (lsu.check_valid),
    .check_warp    (lsu.check_warp),
    .check_long    (lsu.check_long),
    .check_fault   (lsu.check_fault),
    .done_long     (lsu.done_long),
    .done_long_warp(lsu.done_long_warp),
    .inflight      (inflight),
    .lsu_inflight  (lsu_inflight),
    .long_inflight (long_inflight),
    .stopped       (stopped)
);
`endif
