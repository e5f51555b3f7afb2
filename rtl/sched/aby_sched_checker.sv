// Pool, issue and progress invariants of the scheduler, bound into aby_sched
module aby_sched_checker
  import aby_pkg::*;
#(
    parameter int unsigned COUNT_W = 7,
    parameter int unsigned ISSUE_BOUND = 64 + 2 * WARPS,
    parameter int unsigned PROMOTE_BOUND = 512 * WARPS
) (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic      [         WARPS-1:0][        1:0] pool,
    input logic                                        launch_valid,
    input warp_t                                       launch_warp,
    input logic                                        finish_valid,
    input warp_t                                       finish_warp,
    input logic      [ACTIVE_LIMIT_W-1:0]              active_count,
    input logic      [ACTIVE_LIMIT_W-1:0]              active_limit,
    input logic      [       ISSUE_W-1:0]              pick_valid,
    input warp_t     [       ISSUE_W-1:0]              pick_warp,
    input logic      [         WARPS-1:0]              ready,
    input logic      [         WARPS-1:0]              waiting,
    input logic      [         WARPS-1:0]              picked,
    input logic      [         WARPS-1:0]              promotable,
    input logic                                        halting,
    input logic      [         WARPS-1:0][COUNT_W-1:0] inflight,
    input logic      [         WARPS-1:0][COUNT_W-1:0] global_est,
    input logic      [               3:0]              done_valid,
    input warp_t     [               3:0]              done_warp,
    input logic      [         WARPS-1:0]              has_slot,
    input rfc_slot_t [         WARPS-1:0]              slot_of,
    input logic      [     RFC_SLOTS-1:0]              slot_used,
    input logic      [         WARPS-1:0]              wq_busy,
    input logic      [       ISSUE_W-1:0]              issue_valid,
    input logic      [       ISSUE_W-1:0]              issue_ready,
    input issue_t    [       ISSUE_W-1:0]              issue_inst,
    input logic                                        flush_valid,
    input logic                                        flush_ready,
    input rfc_slot_t                                   flush_slot
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] ACTIVE = 2'd2;
  localparam logic [1:0] EXITING = 2'd3;

  // Every launched warp is in exactly one pool until its end is reported
  logic [WARPS-1:0] launched;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launched <= '0;
    end else begin
      if (finish_valid) begin
        launched[finish_warp] <= 1'b0;
      end
      if (launch_valid) begin
        launched[launch_warp] <= 1'b1;
      end
    end
  end

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    assert property (@(posedge clk) disable iff (!rst_n) launched[w] == (pool[w] != FREE))
    else $error("sched: warp %0d launched %0d but pool %0d", w, launched[w], pool[w]);

    assert property (@(posedge clk) disable iff (!rst_n) global_est[w] <= inflight[w])
    else $error("sched: warp %0d counts more global than issued", w);

    assert property (@(posedge clk) disable iff (!rst_n) inflight[w] != '1)
    else $error("sched: warp %0d in-flight count overflow", w);

    assert property (@(posedge clk) disable iff (!rst_n)
      has_slot[w] |-> pool[w] != FREE && slot_used[slot_of[w]])
    else $error("sched: warp %0d holds slot %0d that is not in use", w, slot_of[w]);

    // A ready active warp issues within the bound. Cycles in which its issue
    // slot is held by the register path are not counted.
    int unsigned ready_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || !ready[w] || picked[w]) begin
        ready_cycles <= 0;
      end else if (waiting[w]) begin
        ready_cycles <= ready_cycles + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) ready_cycles <= ISSUE_BOUND)
    else $error("sched: ready warp %0d not issued for %0d cycles", w, ready_cycles);

    // A ready pending warp is promoted within the bound
    int unsigned pending_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || !promotable[w] || halting) begin
        pending_cycles <= 0;
      end else begin
        pending_cycles <= pending_cycles + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) pending_cycles <= PROMOTE_BOUND)
    else $error("sched: ready pending warp %0d not promoted for %0d cycles", w, pending_cycles);
  end

  // Each RFC slot in use has exactly one owner
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_rfc_slot
    int unsigned owners;

    always_comb begin
      owners = 0;
      for (int w = 0; w < WARPS; w++) begin
        if (has_slot[w] && slot_of[w] == rfc_slot_t'(s)) begin
          owners++;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) owners == (slot_used[s] ? 1 : 0))
    else $error("sched: slot %0d used %0d with %0d owners", s, slot_used[s], owners);
  end

  // Launch into a free slot, end only when drained
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> pool[launch_warp] == FREE)
  else $error("sched: launch of warp %0d that is not free", launch_warp);

  assert property (@(posedge clk) disable iff (!rst_n)
    finish_valid |-> pool[finish_warp] == EXITING && inflight[finish_warp] == '0
                     && !wq_busy[finish_warp] && !has_slot[finish_warp])
  else $error("sched: warp %0d ends before it drained", finish_warp);

  // Completion of an instruction that was issued
  for (genvar p = 0; p < 4; p++) begin : g_done
    assert property (@(posedge clk) disable iff (!rst_n)
      done_valid[p] |-> inflight[done_warp[p]] != '0)
    else $error("sched: completion for warp %0d with nothing in flight", done_warp[p]);
  end

  // Pool size
  assert property (@(posedge clk) disable iff (!rst_n) active_count <= active_limit)
  else $error("sched: %0d active warps above the limit %0d", active_count, active_limit);

  // Issue
  for (genvar s = 0; s < ISSUE_W; s++) begin : g_slot
    assert property (@(posedge clk) disable iff (!rst_n)
      pick_valid[s] |-> pool[pick_warp[s]] == ACTIVE)
    else $error("sched: slot %0d issues warp %0d that is not active", s, pick_warp[s]);

    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[s] && !issue_ready[s] |=> issue_valid[s] && $stable(
        issue_inst[s]
    ))
    else $error("sched: issue slot %0d dropped or changed a held instruction", s);
  end

  if (ISSUE_W > 1) begin : g_dual
    assert property (@(posedge clk) disable iff (!rst_n)
      !(pick_valid[0] && pick_valid[1] && pick_warp[0] == pick_warp[1]))
    else $error("sched: both slots issue warp %0d", pick_warp[0]);
  end

  // Flush handshake
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_valid && !flush_ready |=> flush_valid && $stable(
      flush_slot
  ))
  else $error("sched: flush request dropped or changed");

endmodule

`ifndef SYNTHESIS
bind aby_sched aby_sched_checker #(
    .COUNT_W(COUNT_W)
) u_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .pool        (pool),
    .launch_valid(launch.valid),
    .launch_warp (launch.warp),
    .finish_valid(finish_valid),
    .finish_warp (finish_warp),
    .active_count(active_count),
    .active_limit(active_limit),
    .pick_valid  (pick_valid),
    .pick_warp   (pick_warp),
    .ready       (can_issue),
    .waiting     (waiting),
    .picked      (picked),
    .promotable  (promotable),
    .halting     (halting),
    .inflight    (inflight),
    .global_est  (global_est),
    .done_valid  (done.valid),
    .done_warp   (done.warp),
    .has_slot    (has_slot),
    .slot_of     (slot_of),
    .slot_used   (slot_used),
    .wq_busy     (wq.busy),
    .issue_valid (issue.valid),
    .issue_ready (issue.ready),
    .issue_inst  (issue.inst),
    .flush_valid (slot.flush_valid),
    .flush_ready (slot.flush_ready),
    .flush_slot  (slot.flush_slot)
);
`endif
