// Two-level warp scheduler. Launched warps wait in the pending pool and are
// promoted, longest-ready first, into an active pool whose size is set at run
// time. Active warps issue greedy-then-oldest against a per-warp scoreboard,
// and a warp that waits on memory or a fence is drained, has its RFC slot
// written back and goes back to pending. A warp at a barrier keeps its place
// until a pending warp needs it.
module aby_sched
  import aby_pkg::*;
(
    input logic clk,
    input logic rst_n,
    aby_ctx_if.unit ctx,
    aby_launch_if.sched launch,
    aby_ibuf_if.sched ibuf,
    aby_simt_if.sched simt,
    aby_issue_if.src issue,
    aby_done_if.sched done,
    aby_slot_if.sched slot,
    aby_lsu_sched_if.sched lsu,
    aby_wq_if.sched wq,
    aby_fault_if.src fault,
    aby_count_if.sched count,
    aby_debug_if.sched dbg
);

  localparam int unsigned DONE_PORTS = 4;
  localparam int unsigned DONE_LSU = 3;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned WAIT_W = 7;
  localparam int unsigned STARVE_CYCLES = 64;
  localparam int unsigned BEHIND_LIMIT = 2;
  localparam int unsigned BEHIND_W = $clog2(BEHIND_LIMIT + 1);
  localparam int unsigned MEM_BOUND_LIMIT = COLLECTORS - 1;
  localparam int unsigned MEM_COUNT_W = $clog2(MEM_BOUND_LIMIT + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [BEHIND_W-1:0] behind_t;
  typedef logic [MEM_COUNT_W-1:0] mem_count_t;

  typedef enum logic [1:0] {
    POOL_FREE,
    POOL_PENDING,
    POOL_ACTIVE,
    POOL_EXITING
  } pool_e;

  typedef enum logic [1:0] {
    HALT_RUN,
    HALT_DRAIN,
    HALT_FLUSH,
    HALT_DONE
  } halt_e;

  function automatic warp_t first_warp(logic [WARPS-1:0] bits);
    return warp_onehot_index(warp_lowest(bits));
  endfunction

  // Per-warp state
  pool_e     [  WARPS-1:0] pool;
  logic      [  WARPS-1:0] demoting;
  logic      [  WARPS-1:0] has_slot;
  rfc_slot_t [  WARPS-1:0] slot_of;
  logic      [  WARPS-1:0] flush_busy;
  logic      [  WARPS-1:0] ctrl_pending;
  logic      [  WARPS-1:0] check_pending;
  behind_t   [  WARPS-1:0] behind;
  logic      [  WARPS-1:0] mem_open;
  mem_count_t              mem_count;
  mem_count_t              mem_recent;
  logic      [  WARPS-1:0] csr_pending;
  logic      [  WARPS-1:0] fence_pending;
  logic      [  WARPS-1:0] stopped;
  count_t    [  WARPS-1:0] inflight;
  count_t    [  WARPS-1:0] long_inflight;
  seq_t      [  WARPS-1:0] seq;
  wait_t     [  WARPS-1:0] since_issue;
  wait_t     [  WARPS-1:0] ready_wait;
  wait_t     [  WARPS-1:0] resident;
  logic      [  WARPS-1:0] promotable_q;
  logic      [  WARPS-1:0] popping;
  halt_e                   halt_state;

  // Scoreboard
  logic      [ISSUE_W-1:0] pick_valid;
  warp_t     [ISSUE_W-1:0] pick_warp;
  logic      [  WARPS-1:0] picked;
  logic      [  WARPS-1:0] hazard;
  logic      [  WARPS-1:0] long_wait;
  logic      [  WARPS-1:0] any_long;

  aby_sched_board #(
      .DONE_PORTS(DONE_PORTS)
  ) u_board (
      .clk        (clk),
      .rst_n      (rst_n),
      .head       (ibuf.head),
      .picked     (picked),
      .clear_valid(done.valid & done.rd_en),
      .clear_warp (done.warp),
      .clear_rd   (done.rd),
      .mark_valid (lsu.mark_valid),
      .mark_warp  (lsu.mark_warp),
      .mark_rd    (lsu.mark_rd),
      .hazard     (hazard),
      .long_wait  (long_wait),
      .any_long   (any_long)
  );

  // Warp conditions
  logic [WARPS-1:0] is_active;
  logic [WARPS-1:0] is_pending;
  logic [WARPS-1:0] head_known;
  logic [WARPS-1:0] short_idle;
  logic [WARPS-1:0] waits;
  logic [WARPS-1:0] promotable;
  logic [WARPS-1:0] demote_want;
  logic [WARPS-1:0] issue_open;
  logic [WARPS-1:0] check_blocks;
  logic [WARPS-1:0] mem_bound;
  logic [WARPS-1:0] mem_blocks;
  logic [ISSUE_W-1:0] mem_room;
  logic [WARPS-1:0] can_issue;
  logic [WARPS-1:0] check_hit;
  logic [WARPS-1:0] illegal_head;
  logic             halting;

  assign halting = ctx.halt_req || halt_state != HALT_RUN;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      is_active[w] = pool[w] == POOL_ACTIVE;
      is_pending[w] = pool[w] == POOL_PENDING;
      head_known[w] = ibuf.head_valid[w] && !ctrl_pending[w] && !check_pending[w];
      waits[w] = simt.bar_wait[w] || fence_pending[w]
               || (head_known[w] ? long_wait[w] : any_long[w]);
      promotable[w] = is_pending[w] && !waits[w] && !ctx.warp_killed[w] && !stopped[w];
      // No demotion starts in the halt flush. A warp without a slot goes
      // pending in that cycle anyway, and a demoting mark would stay on it
      // and count against forced demotions.
      demote_want[w] = is_active[w] && !demoting[w] && !ctx.warp_killed[w] && !stopped[w]
                     && halt_state != HALT_FLUSH
                     && (fence_pending[w] || (head_known[w] && long_wait[w]));
      illegal_head[w] = is_active[w] && !demoting[w] && head_known[w] && !csr_pending[w]
                      && ibuf.head[w].illegal && !ctx.warp_killed[w] && !stopped[w]
                      && !halting;
      // A warp sits out from its flush request to flush_done, whatever asked
      // for the flush. W leaves out the slot being flushed, so a result issued
      // in that time would reach the MRF ahead of the older value that the
      // walker writes back behind it.
      issue_open[w] = is_active[w] && !demoting[w] && !flush_busy[w] && ibuf.head_valid[w]
                    && !ctrl_pending[w] && !ibuf.head[w].illegal && !csr_pending[w]
                    && !fence_pending[w] && !ctx.warp_killed[w] && !stopped[w] && !halting
                    && (!ibuf.head[w].is_csr || inflight[w] == '0);
      // Behind an unchecked memory instruction only a few integer, FP and
      // divide instructions issue. The load-store unit can refuse M for
      // hundreds of cycles, and M's younger instructions wait in holders
      // until it is dispatched, so without the limit one warp could take
      // every collector.
      check_blocks[w] = check_pending[w] && (ibuf.head[w].unit == UNIT_LSU || ibuf.head[w].is_ctrl
                                             || 32'(behind[w]) >= BEHIND_LIMIT);
      // A memory instruction and the work behind its address check wait for
      // the load-store unit in R and in the collectors, so only
      // MEM_BOUND_LIMIT of them are in flight and the other warps always
      // find a collector.
      mem_bound[w] = ibuf.head[w].unit == UNIT_LSU || check_pending[w];
      if (ISSUE_W > 1 && ibuf.head[w].unit == UNIT_FPU) begin
        mem_blocks[w] = mem_bound[w] && !mem_room[ISSUE_W-1];
      end else begin
        mem_blocks[w] = mem_bound[w] && !mem_room[0];
      end
      can_issue[w] = issue_open[w] && !check_blocks[w] && !mem_blocks[w] && !hazard[w]
                   && !popping[w];
    end
  end

  // Launch, promotion, issue and ready order
  logic [WARPS-1:0][WARPS-1:0] launch_older;
  logic [WARPS-1:0][WARPS-1:0] active_older;
  logic [WARPS-1:0][WARPS-1:0] ready_older;
  logic [WARPS-1:0][WARPS-1:0] issue_older;
  logic [WARPS-1:0]            launch_touch;
  logic [WARPS-1:0]            promote_touch;

  always_comb begin
    launch_touch = '0;
    if (launch.valid) begin
      launch_touch[launch.warp] = 1'b1;
    end
  end

  aby_sched_age #(
      .N(WARPS)
  ) u_launch_age (
      .clk   (clk),
      .rst_n (rst_n),
      .touch (launch_touch),
      .older_than (launch_older)
  );

  aby_sched_age #(
      .N(WARPS)
  ) u_active_age (
      .clk   (clk),
      .rst_n (rst_n),
      .touch (promote_touch),
      .older_than (active_older)
  );

  aby_sched_age #(
      .N(WARPS)
  ) u_issue_age (
      .clk   (clk),
      .rst_n (rst_n),
      .touch (picked | promote_touch),
      .older_than (issue_older)
  );

  aby_sched_age #(
      .N(WARPS)
  ) u_ready_age (
      .clk   (clk),
      .rst_n (rst_n),
      .touch (promotable & ~promotable_q),
      .older_than (ready_older)
  );

  // Issue
  logic [WARPS-1:0] overdue;
  // Only the bound checker reads the waiting set
  // verilator lint_off UNUSEDSIGNAL
  logic [WARPS-1:0] waiting;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      overdue[w] = 32'(since_issue[w]) >= STARVE_CYCLES;
    end
  end

  aby_sched_issue u_issue (
      .clk         (clk),
      .rst_n       (rst_n),
      .head        (ibuf.head),
      .can_issue   (can_issue),
      .popping     (popping),
      .halting     (halting),
      .overdue     (overdue),
      .launch_older(launch_older),
      .issue_older (issue_older),
      .active_mask (simt.active_mask),
      .seq         (seq),
      .has_slot    (has_slot),
      .slot_of     (slot_of),
      .pick_valid  (pick_valid),
      .pick_warp   (pick_warp),
      .picked      (picked),
      .waiting     (waiting),
      .issue       (issue)
  );

  // Buffer pops leave from flops, so fetch moves a picked warp's head a
  // cycle late. The warp sits out the cycle of its pop, because the head it
  // shows then has already issued.
  logic  [ISSUE_W-1:0] pop_valid_q;
  warp_t [ISSUE_W-1:0] pop_warp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_valid_q <= '0;
      popping     <= '0;
    end else begin
      pop_valid_q <= pick_valid;
      popping     <= picked;
    end
  end

  always_ff @(posedge clk) begin
    pop_warp_q <= pick_warp;
  end

  assign ibuf.pop_valid = pop_valid_q;
  assign ibuf.pop_warp  = pop_warp_q;

  // Exit and kill
  logic [WARPS-1:0] exit_hit;
  logic [WARPS-1:0] kill_hit;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      exit_hit[w] = simt.exit_valid && simt.exit_warp == warp_t'(w);
      kill_hit[w] = ctx.kill_valid && ctx.warp_cta[w] == ctx.kill_cta;
    end
  end

  // Active pool size
  logic [ACTIVE_LIMIT_W-1:0] active_count;
  logic [ACTIVE_LIMIT_W-1:0] active_limit;
  logic                      pool_room;

  always_comb begin
    active_count = '0;
    for (int w = 0; w < WARPS; w++) begin
      active_count = active_count + ACTIVE_LIMIT_W'(is_active[w]);
    end
    active_limit = ctx.active_limit;
    if (32'(ctx.active_limit) < ACTIVE_LIMIT_MIN) begin
      active_limit = ACTIVE_LIMIT_W'(ACTIVE_LIMIT_MIN);
    end else if (32'(ctx.active_limit) > WARPS) begin
      active_limit = ACTIVE_LIMIT_W'(WARPS);
    end
  end

  assign pool_room = active_count < active_limit;

  // Promotion, one warp a cycle, longest ready first. A warp takes part only
  // from the second cycle of its readiness, once its ready age is updated.
  // Otherwise a forced-out warp that is ready again in the cycle it reaches
  // pending still has its old age and takes back the place it has just freed.
  logic      [    WARPS-1:0] promote_request;
  logic      [    WARPS-1:0] promote_oldest;
  logic                      promote_valid;
  warp_t                     promote_warp;
  logic                      slot_free;
  rfc_slot_t                 free_slot;

  aby_sched_oldest #(
      .N(WARPS)
  ) u_promote_oldest (
      .older_than (ready_older),
      .request (promote_request),
      .grant   (promote_oldest)
  );

  assign promote_request = promotable & promotable_q;
  assign promote_valid = (promote_request != '0) && pool_room && !halting;
  assign promote_warp = warp_onehot_index(promote_oldest);
  assign promote_touch = promote_valid ? promote_oldest : '0;

  // A warp promoted while every slot was still held (behind an exiting warp's
  // drop, say) takes the next slot that frees, so that it does not run from
  // the MRF until its next demotion. It takes it only in a cycle in which it
  // can neither be picked nor sits in an issue register, so that every
  // instruction picked before the assignment has reached R without a slot.
  logic              take_slot;
  logic  [WARPS-1:0] slotless;
  logic  [WARPS-1:0] in_issue;
  warp_t             slot_warp;

  always_comb begin
    in_issue = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      if (issue.valid[s]) begin
        in_issue[issue.inst[s].warp] = 1'b1;
      end
    end
    for (int w = 0; w < WARPS; w++) begin
      slotless[w] = is_active[w] && !has_slot[w] && !demoting[w] && !ctx.warp_killed[w]
                  && !can_issue[w] && !in_issue[w];
    end
  end

  assign take_slot = (promote_valid || (slotless != '0 && !halting)) && slot_free
                   && !ctx.rfc_bypass;
  assign slot_warp = promote_valid ? promote_warp : first_warp(slotless);

  // Only the formal harness reads these here
  // verilator lint_off UNUSEDSIGNAL
  count_t    [    WARPS-1:0] lsu_inflight;
  logic      [RFC_SLOTS-1:0] slot_used;
  warp_t     [RFC_SLOTS-1:0] slot_owner;
  logic                      flush_valid_q;
  rfc_slot_t                 flush_slot_q;
  wait_t                     since_promote;
  // verilator lint_on UNUSEDSIGNAL

  // Demotion
  logic  force_demote;
  logic  demote_valid;
  warp_t demote_warp;

  aby_sched_demote #(
      .WAIT_W       (WAIT_W),
      .STARVE_CYCLES(STARVE_CYCLES)
  ) u_demote (
      .clk            (clk),
      .rst_n          (rst_n),
      .is_active      (is_active),
      .is_pending     (is_pending),
      .demoting       (demoting),
      .killed         (ctx.warp_killed),
      .stopped        (stopped),
      .bar_wait       (simt.bar_wait),
      .ready_wait     (ready_wait),
      .resident       (resident),
      .active_older   (active_older),
      .demote_want    (demote_want),
      .promote_request(promote_request),
      .promote_valid  (promote_valid),
      .pool_room      (pool_room),
      .halting        (halting),
      .since_promote  (since_promote),
      .force_demote   (force_demote),
      .demote_valid   (demote_valid),
      .demote_warp    (demote_warp)
  );

  // Slot flushes and assignment
  logic      [    WARPS-1:0] exiting;
  logic                      flush_next;
  warp_t                     flush_pick;
  warp_t                     flushed_warp;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      exiting[w] = pool[w] == POOL_EXITING;
    end
  end

  aby_sched_slots u_slots (
      .clk          (clk),
      .rst_n        (rst_n),
      .is_active    (is_active),
      .exiting      (exiting),
      .demoting     (demoting),
      .has_slot     (has_slot),
      .slot_of      (slot_of),
      .flush_busy   (flush_busy),
      .short_idle   (short_idle),
      .halt_flush   (halt_state == HALT_FLUSH),
      .stopped      (stopped),
      .take_slot    (take_slot),
      .slot_warp    (slot_warp),
      .slot         (slot),
      .slot_used    (slot_used),
      .slot_owner   (slot_owner),
      .slot_free    (slot_free),
      .free_slot    (free_slot),
      .flush_valid_q(flush_valid_q),
      .flush_slot_q (flush_slot_q),
      .flush_next   (flush_next),
      .flush_pick   (flush_pick),
      .flushed_warp (flushed_warp)
  );

  // Warp end: no slot, nothing in flight and nothing in the write queue
  logic  [WARPS-1:0] finish_ready;
  logic              finish_valid;
  warp_t             finish_warp;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      finish_ready[w] = pool[w] == POOL_EXITING && !has_slot[w] && !flush_busy[w]
                      && inflight[w] == '0 && !wq.busy[w];
    end
  end

  assign finish_valid = finish_ready != '0;
  assign finish_warp  = first_warp(finish_ready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch.done_valid <= 1'b0;
    end else begin
      launch.done_valid <= finish_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (finish_valid) begin
      launch.done_warp <= finish_warp;
    end
  end

  // Debug halt
  logic all_drained;

  always_comb begin
    all_drained = (wq.busy == '0) && (issue.valid == '0);
    for (int w = 0; w < WARPS; w++) begin
      if (inflight[w] != '0) begin
        all_drained = 1'b0;
      end
    end
  end

  halt_e halt_next;
  logic  halted_q;

  always_comb begin
    halt_next = halt_state;
    if (!ctx.halt_req) begin
      halt_next = HALT_RUN;
    end else begin
      unique case (halt_state)
        HALT_RUN:  halt_next = HALT_DRAIN;
        HALT_DRAIN: begin
          if (all_drained) begin
            halt_next = HALT_FLUSH;
          end
        end
        HALT_FLUSH: begin
          if (is_active == '0 && flush_busy == '0) begin
            halt_next = HALT_DONE;
          end
        end
        HALT_DONE: halt_next = HALT_DONE;
        default:   halt_next = HALT_RUN;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halt_state <= HALT_RUN;
      halted_q   <= 1'b0;
    end else begin
      halt_state <= halt_next;
      halted_q   <= halt_next == HALT_DONE;
    end
  end

  assign dbg.halted = halted_q;

  // Illegal instruction fault, reported once per warp
  logic  illegal_valid;
  warp_t illegal_warp;

  aby_sched_fault u_fault (
      .clk          (clk),
      .rst_n        (rst_n),
      .illegal_head (illegal_head),
      .head         (ibuf.head),
      .active_mask  (simt.active_mask),
      .illegal_valid(illegal_valid),
      .illegal_warp (illegal_warp),
      .fault        (fault)
  );

  // Per-warp counters and issue blocks
  logic [WARPS-1:0] launch_hit;

  always_comb begin
    launch_hit = '0;
    if (launch.valid) begin
      launch_hit[launch.warp] = 1'b1;
    end
  end

  aby_sched_track #(
      .COUNT_W      (COUNT_W),
      .WAIT_W       (WAIT_W),
      .BEHIND_W     (BEHIND_W),
      .DONE_PORTS   (DONE_PORTS),
      .DONE_LSU     (DONE_LSU),
      .STARVE_CYCLES(STARVE_CYCLES)
  ) u_track (
      .clk          (clk),
      .rst_n        (rst_n),
      .head         (ibuf.head),
      .picked       (picked),
      .launch_hit   (launch_hit),
      .is_active    (is_active),
      .promotable   (promotable),
      .illegal_valid(illegal_valid),
      .illegal_warp (illegal_warp),
      .resolve_valid(simt.resolve_valid),
      .resolve_warp (simt.resolve_warp),
      .done         (done),
      .lsu          (lsu),
      .check_hit    (check_hit),
      .inflight     (inflight),
      .lsu_inflight (lsu_inflight),
      .long_inflight(long_inflight),
      .short_idle   (short_idle),
      .ctrl_pending (ctrl_pending),
      .check_pending(check_pending),
      .csr_pending  (csr_pending),
      .fence_pending(fence_pending),
      .stopped      (stopped),
      .behind       (behind),
      .mem_open     (mem_open),
      .seq          (seq),
      .since_issue  (since_issue),
      .ready_wait   (ready_wait),
      .resident     (resident),
      .promotable_q (promotable_q)
  );

  // Memory-bound work in flight
  aby_sched_membound #(
      .MEM_BOUND_LIMIT(MEM_BOUND_LIMIT),
      .MEM_COUNT_W    (MEM_COUNT_W),
      .BEHIND_W       (BEHIND_W)
  ) u_membound (
      .clk          (clk),
      .rst_n        (rst_n),
      .head         (ibuf.head),
      .picked       (picked),
      .check_pending(check_pending),
      .check_hit    (check_hit),
      .check_valid  (lsu.check_valid),
      .check_warp   (lsu.check_warp),
      .mem_open     (mem_open),
      .behind       (behind),
      .mem_count    (mem_count),
      .mem_recent   (mem_recent),
      .mem_room     (mem_room)
  );

  // Pools and slots
  pool_e     [WARPS-1:0] pool_next;
  logic      [WARPS-1:0] demoting_next;
  logic      [WARPS-1:0] has_slot_next;
  logic      [WARPS-1:0] flush_busy_next;
  rfc_slot_t [WARPS-1:0] slot_of_next;
  logic      [WARPS-1:0] active_q;

  always_comb begin
    pool_next       = pool;
    demoting_next   = demoting;
    has_slot_next   = has_slot;
    flush_busy_next = flush_busy;
    slot_of_next    = slot_of;

    // Demoting warps without a slot go straight back to pending
    for (int w = 0; w < WARPS; w++) begin
      if (is_active[w] && !has_slot[w] && short_idle[w]
          && (demoting[w] || halt_state == HALT_FLUSH)) begin
        pool_next[w] = POOL_PENDING;
        demoting_next[w] = 1'b0;
      end
    end

    // Promotion
    if (promote_valid) begin
      pool_next[promote_warp] = POOL_ACTIVE;
      demoting_next[promote_warp] = 1'b0;
    end
    if (take_slot) begin
      has_slot_next[slot_warp] = 1'b1;
      slot_of_next[slot_warp]  = free_slot;
    end

    // Demotion start
    if (demote_valid) begin
      demoting_next[demote_warp] = 1'b1;
    end

    // Flush request and completion
    if (flush_next) begin
      flush_busy_next[flush_pick] = 1'b1;
    end
    if (slot.flush_done) begin
      has_slot_next[flushed_warp]   = 1'b0;
      flush_busy_next[flushed_warp] = 1'b0;
      if (pool[flushed_warp] == POOL_ACTIVE) begin
        pool_next[flushed_warp] = POOL_PENDING;
        demoting_next[flushed_warp] = 1'b0;
      end
    end

    // Exit and kill
    for (int w = 0; w < WARPS; w++) begin
      if ((exit_hit[w] || kill_hit[w]) && pool[w] != POOL_FREE) begin
        pool_next[w] = POOL_EXITING;
        demoting_next[w] = 1'b0;
      end
    end
    if (finish_valid) begin
      pool_next[finish_warp] = POOL_FREE;
    end

    // Launch
    if (launch.valid) begin
      pool_next[launch.warp] = POOL_PENDING;
      demoting_next[launch.warp] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WARPS; w++) begin
        pool[w] <= POOL_FREE;
      end
      demoting   <= '0;
      has_slot   <= '0;
      flush_busy <= '0;
      active_q   <= '0;
    end else begin
      pool       <= pool_next;
      demoting   <= demoting_next;
      has_slot   <= has_slot_next;
      flush_busy <= flush_busy_next;
      for (int w = 0; w < WARPS; w++) begin
        active_q[w] <= pool_next[w] == POOL_ACTIVE;
      end
    end
  end

  always_ff @(posedge clk) begin
    slot_of <= slot_of_next;
  end

  assign ibuf.active = active_q;

  // Counters
  logic [1:0] used;

  always_comb begin
    used = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      used = used + 2'(pick_valid[s]);
    end
  end

  // FMA-family instructions accepted at the issue port
  logic [1:0] fma_issued;

  always_comb begin
    fma_issued = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      if (issue.valid[s] && issue.ready[s] && issue.inst[s].uop.unit == UNIT_FPU
          && fpu_op_e'(issue.inst[s].uop.op) inside {FPU_FMADD, FPU_FMSUB, FPU_FNMSUB, FPU_FNMADD}) begin
        fma_issued = fma_issued + 1'b1;
      end
    end
  end

  // Counter events leave from flops and reach the counters a cycle late
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count.issue_used <= '0;
      count.issue_idle <= '0;
      count.demotion   <= 1'b0;
      count.fma_issue  <= '0;
    end else begin
      count.issue_used <= used;
      count.issue_idle <= 2'(ISSUE_W) - used;
      count.demotion   <= demote_valid;
      count.fma_issue  <= fma_issued;
    end
  end

endmodule
