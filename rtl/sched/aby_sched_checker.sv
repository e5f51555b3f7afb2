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
    input rfc_slot_t                                   flush_slot,
    input logic                                        promote_valid,
    input warp_t                                       promote_warp,
    input logic      [         WARPS-1:0]              demoting,
    input logic      [         WARPS-1:0]              warp_flushing,
    input logic      [         WARPS-1:0]              exit_hit,
    input logic      [         WARPS-1:0]              kill_hit,
    input logic                                        halt_flush,
    input logic                                        demote_valid,
    input warp_t                                       demote_warp,
    input logic                                        force_demote,
    input logic      [         WARPS-1:0]              overdue,
    input logic                                        kill_valid,
    input cta_t                                        kill_cta,
    input cta_t      [         WARPS-1:0]              warp_cta,
    input logic      [         WARPS-1:0]              bar_wait
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] PENDING = 2'd1;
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

  // Pool moves, each with its cause a cycle earlier
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  for (genvar w = 0; w < WARPS; w++) begin : g_move
    assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      $past(pool[w]) == FREE && pool[w] != FREE |-> $past(launch_valid && launch_warp == warp_t'(w)))
    else $error("sched: warp %0d left the free pool without a launch", w);

    assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      $past(pool[w]) != ACTIVE && pool[w] == ACTIVE
      |-> $past(pool[w] == PENDING && promote_valid && promote_warp == warp_t'(w)))
    else $error("sched: warp %0d became active without a promotion", w);

    assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      $past(pool[w]) == ACTIVE && pool[w] == PENDING |-> $past(demoting[w] || halt_flush || warp_flushing[w]))
    else $error("sched: warp %0d went back to pending without a demotion", w);

    assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      $past(pool[w]) != EXITING && pool[w] == EXITING |-> $past(exit_hit[w] || kill_hit[w]))
    else $error("sched: warp %0d is exiting without an exit or a kill", w);

    assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      $past(pool[w]) != FREE && pool[w] == FREE
      |-> $past(pool[w] == EXITING && finish_valid && finish_warp == warp_t'(w)))
    else $error("sched: warp %0d freed without finishing", w);

    assert property (@(posedge clk) disable iff (!rst_n)
      has_slot[w] |-> pool[w] == ACTIVE || pool[w] == EXITING)
    else $error("sched: warp %0d holds an RFC slot in pool %0d", w, pool[w]);

    assert property (@(posedge clk) disable iff (!rst_n)
      picked[w] |-> pool[w] == ACTIVE && !demoting[w])
    else $error("sched: warp %0d issues while demoting", w);
  end

  // Cover points
  logic fault_at_barrier;
  logic starving_pick;
  logic demote_with_global;

  always_comb begin
    fault_at_barrier = 1'b0;
    starving_pick = 1'b0;
    for (int w = 0; w < WARPS; w++) begin
      if (kill_valid && warp_cta[w] == kill_cta && bar_wait[w] && pool[w] != FREE) begin
        fault_at_barrier = 1'b1;
      end
      if (picked[w] && overdue[w]) begin
        starving_pick = 1'b1;
      end
    end
    demote_with_global = demote_valid && global_est[demote_warp] != '0;
  end

  // verilator lint_off UNUSEDSIGNAL
  covergroup sched_cover @(posedge clk);
    option.per_instance = 0;
    fault_barrier: coverpoint fault_at_barrier iff (rst_n) {bins hit = {1'b1};}
    forced_demotion: coverpoint force_demote iff (rst_n) {bins hit = {1'b1};}
    starving_pick: coverpoint starving_pick iff (rst_n) {bins hit = {1'b1};}
    demote_global: coverpoint demote_with_global iff (rst_n) {bins hit = {1'b1};}
  endgroup

  sched_cover cover_sched = new();
  // verilator lint_on UNUSEDSIGNAL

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
    .flush_slot  (slot.flush_slot),
    .promote_valid(promote_valid),
    .promote_warp(promote_warp),
    .demoting    (demoting),
    .warp_flushing(flush_busy),
    .exit_hit    (exit_hit),
    .kill_hit    (kill_hit),
    .halt_flush  (halt_state == HALT_FLUSH),
    .demote_valid(demote_valid),
    .demote_warp (demote_warp),
    .force_demote(force_demote),
    .overdue     (overdue),
    .kill_valid  (ctx.kill_valid),
    .kill_cta    (ctx.kill_cta),
    .warp_cta    (ctx.warp_cta),
    .bar_wait    (simt.bar_wait)
);
`endif
