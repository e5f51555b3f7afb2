// Pool, issue and progress invariants of the scheduler, bound into aby_sched
module aby_sched_checker
  import aby_pkg::*;
#(
    parameter int unsigned COUNT_W = 7,
    parameter int unsigned BEHIND_LIMIT = 2,
    parameter int unsigned MEM_BOUND_LIMIT = 3,
    parameter int unsigned MEM_COUNT_W = 2,
    parameter int unsigned STARVE_CYCLES = 64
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
    input logic      [       ISSUE_W-1:0][  WARPS-1:0] last_pick,
    input logic      [         WARPS-1:0]              promotable,
    input logic                                        halting,
    input logic      [         WARPS-1:0][COUNT_W-1:0] inflight,
    input logic      [         WARPS-1:0][COUNT_W-1:0] long_inflight,
    input logic      [               3:0]              done_valid,
    input warp_t     [               3:0]              done_warp,
    input logic                                        check_valid,
    input warp_t                                       check_warp,
    input logic                                        check_long,
    input uop_t      [         WARPS-1:0]              head,
    input logic                                        done_long,
    input warp_t                                       done_long_warp,
    input logic      [         WARPS-1:0]              demoting,
    input logic      [         WARPS-1:0]              short_idle,
    input logic      [         WARPS-1:0]              killed,
    input logic                                        flush_done,
    input rfc_slot_t                                   flush_done_slot,
    input logic      [         WARPS-1:0]              has_slot,
    input rfc_slot_t [         WARPS-1:0]              slot_of,
    input logic      [         WARPS-1:0]              wq_busy,
    input logic      [       ISSUE_W-1:0]              issue_valid,
    input logic      [       ISSUE_W-1:0]              issue_ready,
    input issue_t    [       ISSUE_W-1:0]              issue_inst,
    input logic                                        flush_valid,
    input logic                                        flush_ready,
    input rfc_slot_t                                   flush_slot,
    input logic                                        promote_valid,
    input warp_t                                       promote_warp,
    input logic      [         WARPS-1:0]              warp_flushing,
    input logic                                        flush_next,
    input warp_t                                       flush_pick,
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
    input logic      [         WARPS-1:0]              bar_wait,
    input logic      [   MEM_COUNT_W-1:0]              mem_count,
    input logic      [         WARPS-1:0]              limit_held
);

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] PENDING = 2'd1;
  localparam logic [1:0] ACTIVE = 2'd2;
  localparam logic [1:0] EXITING = 2'd3;

  // Progress bounds of the specification. The issue bound counts the cycles in
  // which a ready warp could have taken its issue slot. The promotion bound
  // counts the cycles of a ready pending warp's wait that are not spent
  // draining demotions, and the drains are bounded by the units.
  int unsigned issue_bound;
  int unsigned promote_bound;

  assign issue_bound   = STARVE_CYCLES + 32'(active_limit) - 1;
  assign promote_bound = STARVE_CYCLES * (WARPS + 1) + 8 * WARPS + 3 * 32'(active_limit);

  logic        [    WARPS-1:0] starved;
  logic        [    WARPS-1:0] held_by_drain;
  logic        [    WARPS-1:0] model_idle;
  logic        [RFC_SLOTS-1:0] slot_flushing;
  int unsigned                 starved_count;
  int unsigned                 demoting_count;
  logic                        victim_free;
  logic                        force_due;
  logic                        draining;

  // Every launched warp is in exactly one pool until its end is reported
  logic        [    WARPS-1:0] launched;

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

    // Work that can still touch the warp's RFC slot, counted from the
    // interfaces alone. The load-store unit's long report may trail its
    // completion on done by one cycle, never more.
    logic [COUNT_W-1:0] model_inflight;
    logic [COUNT_W-1:0] model_long;
    logic [        2:0] model_done;
    logic               model_lsu_done;

    always_comb begin
      model_done = '0;
      for (int p = 0; p < 4; p++) begin
        model_done += 3'(done_valid[p] && done_warp[p] == warp_t'(w));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        model_inflight <= '0;
        model_long <= '0;
        model_lsu_done <= 1'b0;
      end else begin
        model_inflight <= model_inflight + COUNT_W'(picked[w]) - COUNT_W'(model_done);
        model_long <= model_long + COUNT_W'(check_valid && check_long && check_warp == warp_t'(w))
                    - COUNT_W'(done_long && done_long_warp == warp_t'(w));
        model_lsu_done <= done_valid[3] && done_warp[3] == warp_t'(w);
      end
    end

    assign model_idle[w] = model_inflight + COUNT_W'(model_lsu_done) == model_long;

    assert property (@(posedge clk) disable iff (!rst_n) short_idle[w] == model_idle[w])
    else
      $error(
          "sched: warp %0d short-latency idle %0d, but the interfaces say %0d",
          w,
          short_idle[w],
          model_idle[w]
      );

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

    assert property (@(posedge clk) disable iff (!rst_n) ready_cycles <= issue_bound)
    else
      $error(
          "sched: ready warp %0d not issued for %0d cycles (bound %0d)",
          w,
          ready_cycles,
          issue_bound
      );

    // The same bound holds for a warp that the memory-bound limit holds back
    // now and then. Cycles in which only the limit holds it neither count nor
    // end the wait, because the warp stays overdue and the room that comes
    // back goes to the longest-idle overdue warp first.
    int unsigned limit_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || !(ready[w] || limit_held[w]) || picked[w]) begin
        limit_cycles <= 0;
      end else if (waiting[w]) begin
        limit_cycles <= limit_cycles + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) limit_cycles <= issue_bound)
    else
      $error(
          "sched: warp %0d held by the memory-bound limit, ready and not issued for %0d cycles (bound %0d)",
          w,
          limit_cycles,
          issue_bound
      );

    // A ready pending warp is promoted within the bound
    int unsigned pending_cycles;
    int unsigned ready_run;

    always_ff @(posedge clk) begin
      if (!rst_n || !promotable[w]) begin
        ready_run <= 0;
      end else if (ready_run < STARVE_CYCLES) begin
        ready_run <= ready_run + 1;
      end
    end

    assign starved[w] = promotable[w] && ready_run >= STARVE_CYCLES;

    always_ff @(posedge clk) begin
      if (!rst_n || !promotable[w] || halting) begin
        pending_cycles <= 0;
      end else if (!draining) begin
        pending_cycles <= pending_cycles + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) pending_cycles <= promote_bound)
    else
      $error(
          "sched: ready pending warp %0d not promoted for %0d cycles (bound %0d)",
          w,
          pending_cycles,
          promote_bound
      );

    // A demoting warp is held by its own drain while work that can touch its
    // RFC slot is in flight, or while the RFC holds a flush request or flushes
    // its slot
    assign held_by_drain[w] = !model_idle[w] || (has_slot[w] && slot_flushing[slot_of[w]])
                            || (flush_valid && !flush_ready);
  end

  // Slots in the RFC's flush
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_flushing <= '0;
    end else begin
      if (flush_done) begin
        slot_flushing[flush_done_slot] <= 1'b0;
      end
      if (flush_valid && flush_ready) begin
        slot_flushing[flush_slot] <= 1'b1;
      end
    end
  end

  // The promotion wait is a drain when the pool is full, every demotion under
  // way is held by its drain, and no further forced demotion is due
  always_comb begin
    starved_count = 0;
    demoting_count = 0;
    victim_free = 1'b0;
    draining = active_count >= active_limit;
    for (int w = 0; w < WARPS; w++) begin
      starved_count += starved[w] ? 1 : 0;
      if (pool[w] == ACTIVE && demoting[w]) begin
        demoting_count++;
        if (!held_by_drain[w]) begin
          draining = 1'b0;
        end
      end
      if (pool[w] == ACTIVE && !demoting[w] && !killed[w]) begin
        victim_free = 1'b1;
      end
    end
    force_due = starved_count > demoting_count && victim_free;
    if (force_due) begin
      draining = 1'b0;
    end
  end

  // Promotion order: no ready pending warp has waited longer than the warp
  // that is promoted
  longint             now;
  longint             ready_since  [WARPS];
  logic   [WARPS-1:0] promotable_q;
  logic   [WARPS-1:0] was_pending;
  logic   [WARPS-1:0] order_broken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now <= 0;
      promotable_q <= '0;
    end else begin
      now <= now + 1;
      promotable_q <= promotable;
      for (int w = 0; w < WARPS; w++) begin
        if (promotable[w] && !promotable_q[w]) begin
          ready_since[w] <= now;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      was_pending <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        was_pending[w] <= pool[w] == PENDING;
      end
    end
  end

  always_comb begin
    order_broken = '0;
    for (int x = 0; x < WARPS; x++) begin
      if (was_pending[x] && pool[x] == ACTIVE) begin
        for (int w = 0; w < WARPS; w++) begin
          if (w != x && promotable_q[w] && pool[w] == PENDING && ready_since[w] < ready_since[x]) begin
            order_broken[x] = 1'b1;
          end
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) order_broken == '0)
  else $error("sched: warp promoted ahead of a warp that was ready longer (%b)", order_broken);

  // A demoting mark outside the active pool would count against forced
  // demotions for as long as the warp stays pending
  for (genvar w = 0; w < WARPS; w++) begin : g_demoting
    assert property (@(posedge clk) disable iff (!rst_n) demoting[w] |-> pool[w] == ACTIVE)
    else $error("sched: warp %0d marked demoting outside the active pool", w);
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

    // The drain bound of the formal proof counts only the work a warp had
    // when its demotion started, so the count must not grow while it demotes
    assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      $past(demoting[w]) |-> inflight[w] <= $past(inflight[w]))
    else $error("sched: warp %0d took new work while demoting", w);
  end

  // Slot flushes against issue. A warp issues nothing from its flush request
  // to flush_done, whether the request is still in the scheduler, held by the
  // RFC or being walked, and its flush is requested only when none of its
  // work is between issue and W.
  for (genvar w = 0; w < WARPS; w++) begin : g_flush
    assert property (@(posedge clk) disable iff (!rst_n) picked[w] |-> !warp_flushing[w])
    else $error("sched: warp %0d issues while its slot flush is requested or running", w);

    assert property (@(posedge clk) disable iff (!rst_n)
      picked[w] && has_slot[w] |-> !slot_flushing[slot_of[w]]
                                   && !(flush_valid && flush_slot == slot_of[w]))
    else $error("sched: warp %0d issues while the RFC holds or walks the flush of its slot", w);

    assert property (@(posedge clk) disable iff (!rst_n)
      flush_next && flush_pick == warp_t'(w) |-> model_idle[w] && !picked[w])
    else $error("sched: flush of warp %0d requested with work between issue and W", w);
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
    demote_with_global = demote_valid && long_inflight[demote_warp] != '0;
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

  // Issue behind an unchecked memory instruction, counted from the picks and
  // checks alone. Only integer, FP and divide work may issue there. The
  // properties use module-level vectors only, because Verilator 5.052
  // evaluated a |=> property of one generate instance on the nets of another.
  logic [WARPS-1:0]              check_hit;
  logic [WARPS-1:0]              launch_hit;
  logic [WARPS-1:0][COUNT_W-1:0] unchecked;
  logic [WARPS-1:0][COUNT_W-1:0] behind;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      check_hit[w]  = check_valid && check_warp == warp_t'(w);
      launch_hit[w] = launch_valid && launch_warp == warp_t'(w);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unchecked <= '0;
      behind <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        unchecked[w] <= unchecked[w] + COUNT_W'(picked[w] && head[w].unit == UNIT_LSU)
                      - COUNT_W'(check_hit[w]);
        if (check_hit[w] || launch_hit[w]) begin
          behind[w] <= '0;
        end else if (picked[w] && unchecked[w] != '0) begin
          behind[w] <= behind[w] + 1'b1;
        end
      end
    end
  end

  for (genvar w = 0; w < WARPS; w++) begin : g_unchecked
    assert property (@(posedge clk) disable iff (!rst_n) unchecked[w] <= 1)
    else $error("sched: warp %0d has %0d unchecked memory instructions", w, unchecked[w]);

    assert property (@(posedge clk) disable iff (!rst_n)
      picked[w] && unchecked[w] != '0 |-> head[w].unit != UNIT_LSU && !head[w].is_ctrl
                                          && !head[w].is_csr)
    else $error("sched: warp %0d issued a memory, control or CSR instruction past an unchecked access", w);

    assert property (@(posedge clk) disable iff (!rst_n) 32'(behind[w]) <= BEHIND_LIMIT)
    else $error("sched: warp %0d issued %0d instructions past an unchecked access", w, behind[w]);
  end

  // Memory-bound work in flight, summed from the counts above, stays within
  // the limit and agrees with the scheduler's own count
  int unsigned mem_bound_total;

  always_comb begin
    mem_bound_total = 0;
    for (int w = 0; w < WARPS; w++) begin
      mem_bound_total += 32'(unchecked[w]) + 32'(behind[w]);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) mem_bound_total <= MEM_BOUND_LIMIT)
  else $error("sched: %0d memory-bound instructions in flight, limit %0d", mem_bound_total,
              MEM_BOUND_LIMIT);

  assert property (@(posedge clk) disable iff (!rst_n) mem_bound_total == 32'(mem_count))
  else $error("sched: memory-bound count %0d, picks and checks give %0d", mem_count,
              mem_bound_total);

  // A warp launches with nothing counted, so launch never drops a count
  for (genvar w = 0; w < WARPS; w++) begin : g_launch_count
    assert property (@(posedge clk) disable iff (!rst_n)
      launch_hit[w] |-> unchecked[w] == '0 && behind[w] == '0)
    else $error("sched: warp %0d launched with memory-bound work counted", w);
  end

  // Launch into a free slot, end only when drained
  assert property (@(posedge clk) disable iff (!rst_n) launch_valid |-> pool[launch_warp] == FREE)
  else $error("sched: launch of warp %0d that is not free", launch_warp);

  assert property (@(posedge clk) disable iff (!rst_n)
    finish_valid |-> pool[finish_warp] == EXITING && inflight[finish_warp] == '0
                     && !wq_busy[finish_warp] && !has_slot[finish_warp])
  else $error("sched: warp %0d ends before it drained", finish_warp);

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

    // A greedy grant is the held vector itself
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(last_pick[s]))
    else $error("sched: slot %0d holds more than one greedy warp", s);
  end

  if (ISSUE_W > 1) begin : g_dual
    assert property (@(posedge clk) disable iff (!rst_n)
      !(pick_valid[0] && pick_valid[1] && pick_warp[0] == pick_warp[1]))
    else $error("sched: both slots issue warp %0d", pick_warp[0]);
  end

endmodule

`ifndef SYNTHESIS
bind aby_sched aby_sched_checker #(
    .COUNT_W      (COUNT_W),
    .BEHIND_LIMIT (BEHIND_LIMIT),
    .MEM_BOUND_LIMIT(MEM_BOUND_LIMIT),
    .MEM_COUNT_W  (MEM_COUNT_W),
    .STARVE_CYCLES(STARVE_CYCLES)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .pool           (pool),
    .launch_valid   (launch.valid),
    .launch_warp    (launch.warp),
    .finish_valid   (finish_valid),
    .finish_warp    (finish_warp),
    .active_count   (active_count),
    .active_limit   (active_limit),
    .pick_valid     (pick_valid),
    .pick_warp      (pick_warp),
    .ready          (can_issue),
    .waiting        (waiting),
    .picked         (picked),
    .last_pick      (u_issue.last_onehot),
    .promotable     (promotable),
    .halting        (halting),
    .inflight       (inflight),
    .long_inflight  (long_inflight),
    .done_valid     (done.valid),
    .done_warp      (done.warp),
    .check_valid    (lsu.check_valid),
    .check_warp     (lsu.check_warp),
    .check_long     (lsu.check_long),
    .head           (ibuf.head),
    .done_long      (lsu.done_long),
    .done_long_warp (lsu.done_long_warp),
    .demoting       (demoting),
    .short_idle     (short_idle),
    .killed         (ctx.warp_killed),
    .flush_done     (slot.flush_done),
    .flush_done_slot(slot.flush_done_slot),
    .has_slot       (has_slot),
    .slot_of        (slot_of),
    .wq_busy        (wq.busy),
    .issue_valid    (issue.valid),
    .issue_ready    (issue.ready),
    .issue_inst     (issue.inst),
    .flush_valid    (slot.flush_valid),
    .flush_ready    (slot.flush_ready),
    .flush_slot     (slot.flush_slot),
    .promote_valid(promote_valid),
    .promote_warp(promote_warp),
    .warp_flushing(flush_busy),
    .flush_next  (flush_next),
    .flush_pick  (flush_pick),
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
    .bar_wait    (simt.bar_wait),
    .mem_count   (mem_count + mem_recent),
    .limit_held  (issue_open & ~check_blocks & ~hazard & mem_blocks)
);
`endif
