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
  localparam int unsigned DONE_SUM_W = 3;
  localparam int unsigned BEHIND_LIMIT = 2;
  localparam int unsigned BEHIND_W = $clog2(BEHIND_LIMIT + 1);
  localparam int unsigned MEM_BOUND_LIMIT = COLLECTORS - 1;
  localparam int unsigned MEM_COUNT_W = $clog2(MEM_BOUND_LIMIT + 1);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [WAIT_W-1:0] wait_t;
  typedef logic [BEHIND_W-1:0] behind_t;
  typedef logic [MEM_COUNT_W-1:0] mem_count_t;
  typedef logic [$clog2(WARPS+1)-1:0] warp_count_t;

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
  logic      [ISSUE_W-1:0] mem_picked_q;
  mem_count_t              mem_recent;
  logic      [  WARPS-1:0] csr_pending;
  logic      [  WARPS-1:0] fence_pending;
  logic      [  WARPS-1:0] stopped;
  count_t    [  WARPS-1:0] inflight;
  count_t    [  WARPS-1:0] lsu_inflight;
  count_t    [  WARPS-1:0] long_inflight;
  seq_t      [  WARPS-1:0] seq;
  wait_t     [  WARPS-1:0] since_issue;
  wait_t     [  WARPS-1:0] ready_wait;
  wait_t     [  WARPS-1:0] resident;
  logic      [  WARPS-1:0] promotable_q;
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

  // Room for memory-bound work, per issue lane, from flops only. The picks
  // of the last cycle reach mem_count a cycle late, so they are added here.
  // Lane 1 leaves a place for a pick of lane 0 in the same cycle, so two
  // picks never pass the limit.
  always_comb begin
    mem_recent = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      mem_recent = mem_recent + mem_count_t'(mem_picked_q[s]);
    end
    for (int s = 0; s < ISSUE_W; s++) begin
      mem_room[s] = 32'(mem_count) + 32'(mem_recent) + s + 1 <= MEM_BOUND_LIMIT;
    end
  end

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      is_active[w] = pool[w] == POOL_ACTIVE;
      is_pending[w] = pool[w] == POOL_PENDING;
      head_known[w] = ibuf.head_valid[w] && !ctrl_pending[w] && !check_pending[w];
      short_idle[w] = inflight[w] == long_inflight[w];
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
      issue_open[w] = is_active[w] && !demoting[w] && ibuf.head_valid[w] && !ctrl_pending[w]
                    && !ibuf.head[w].illegal && !csr_pending[w] && !fence_pending[w]
                    && !ctx.warp_killed[w] && !stopped[w] && !halting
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
      can_issue[w] = issue_open[w] && !check_blocks[w] && !mem_blocks[w] && !hazard[w];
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

  assign ibuf.pop_valid = pick_valid;
  assign ibuf.pop_warp  = pick_warp;

  // Per-warp issue and completion events
  logic [WARPS-1:0]                 issue_lsu;
  logic [WARPS-1:0]                 issue_ctrl;
  logic [WARPS-1:0]                 issue_mem;
  logic [WARPS-1:0]                 issue_csr;
  logic [WARPS-1:0]                 issue_fence;
  logic [WARPS-1:0][DONE_SUM_W-1:0] done_count;
  logic [WARPS-1:0]                 done_lsu;
  logic [WARPS-1:0]                 resolve_hit;
  logic [WARPS-1:0]                 exit_hit;
  logic [WARPS-1:0]                 kill_hit;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      issue_lsu[w]   = picked[w] && ibuf.head[w].unit == UNIT_LSU;
      issue_ctrl[w]  = picked[w] && ibuf.head[w].is_ctrl;
      issue_fence[w] = issue_lsu[w] && ibuf.head[w].op == 6'(LSU_FENCE);
      issue_mem[w]   = picked[w] && ibuf.head[w].is_mem && !issue_fence[w];
      issue_csr[w]   = picked[w] && ibuf.head[w].is_csr;
      done_count[w]  = '0;
      for (int p = 0; p < DONE_PORTS; p++) begin
        if (done.valid[p] && done.warp[p] == warp_t'(w)) begin
          done_count[w] = done_count[w] + 1'b1;
        end
      end
      done_lsu[w] = done.valid[DONE_LSU] && done.warp[DONE_LSU] == warp_t'(w);
      check_hit[w] = lsu.check_valid && lsu.check_warp == warp_t'(w);
      resolve_hit[w] = simt.resolve_valid && simt.resolve_warp == warp_t'(w);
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
  logic      [RFC_SLOTS-1:0] slot_used;
  warp_t     [RFC_SLOTS-1:0] slot_owner;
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

  always_comb begin
    slot_free = 1'b0;
    free_slot = '0;
    for (int s = RFC_SLOTS - 1; s >= 0; s--) begin
      if (!slot_used[s]) begin
        slot_free = 1'b1;
        free_slot = rfc_slot_t'(s);
      end
    end
  end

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

  // Demotion, one start a cycle. A pending warp that has been ready for
  // STARVE_CYCLES while the pool is full forces out the longest-active warp,
  // because active warps spinning on shared memory never demote themselves.
  // Each starved warp gets a demotion of its own, so that one victim that
  // drains slowly holds up only the warp it was chosen for. Only a warp that
  // has been active for STARVE_CYCLES can be forced out, or with many starved
  // warps every warp would be demoted as soon as it is promoted. The starved set
  // is taken from registers only, to keep the counts off the scoreboard
  // path, and a warp that stopped being ready this cycle may count once more.
  // We force nothing while the pool still turns over by itself. Promotion
  // takes the longest-ready warp first, so a starved warp only waits for the
  // next promotion, and forcing warps out at barriers and loads on top of
  // their own demotions kept the RFC flush busy most of the time.
  logic        [WARPS-1:0] starved_pending;
  wait_t                   since_promote;
  logic                    pool_stalled;
  logic        [WARPS-1:0] victim_request;
  logic        [WARPS-1:0] victim;
  warp_count_t             starved_count;
  warp_count_t             demoting_count;
  logic                    force_demote;
  logic                    demote_valid;
  warp_t                   demote_warp;

  always_comb begin
    starved_count  = '0;
    demoting_count = '0;
    for (int w = 0; w < WARPS; w++) begin
      starved_pending[w] = is_pending[w] && 32'(ready_wait[w]) >= STARVE_CYCLES;
      victim_request[w]  = is_active[w] && !demoting[w] && !ctx.warp_killed[w]
                         && 32'(resident[w]) >= STARVE_CYCLES;
      starved_count = starved_count + warp_count_t'(starved_pending[w]);
      demoting_count = demoting_count + warp_count_t'(demoting[w]);
    end
  end

  aby_sched_oldest #(
      .N(WARPS)
  ) u_victim_oldest (
      .older_than (active_older),
      .request (victim_request),
      .grant   (victim)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || promote_valid) begin
      since_promote <= '0;
    end else if (32'(since_promote) < STARVE_CYCLES) begin
      since_promote <= since_promote + 1'b1;
    end
  end

  assign pool_stalled = 32'(since_promote) >= STARVE_CYCLES;
  assign force_demote = pool_stalled && (starved_count > demoting_count) && !pool_room
                      && !halting && (victim != '0);

  // Barrier waiters keep their slots until a pending warp that could be
  // promoted finds the pool full. Then one waiter per such warp is demoted,
  // longest active first. The pending warps are counted from the previous
  // cycle's promotion requests, less the warp promoted in it, to keep the
  // count off the scoreboard path.
  logic        [WARPS-1:0] barrier_request;
  logic        [WARPS-1:0] barrier_victim;
  warp_count_t             promote_count;
  warp_count_t             promote_count_q;
  logic                    barrier_demote;

  always_comb begin
    promote_count = '0;
    for (int w = 0; w < WARPS; w++) begin
      promote_count = promote_count + warp_count_t'(promote_request[w] && !promote_touch[w]);
      barrier_request[w] = is_active[w] && !demoting[w] && !ctx.warp_killed[w] && !stopped[w]
                         && simt.bar_wait[w];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promote_count_q <= '0;
    end else begin
      promote_count_q <= promote_count;
    end
  end

  aby_sched_oldest #(
      .N(WARPS)
  ) u_barrier_oldest (
      .older_than (active_older),
      .request (barrier_request),
      .grant   (barrier_victim)
  );

  assign barrier_demote = (promote_count_q > demoting_count) && !pool_room && !halting
                        && (barrier_victim != '0);

  assign demote_valid = (demote_want != '0) || barrier_demote || force_demote;

  always_comb begin
    if (demote_want != '0) begin
      demote_warp = first_warp(demote_want);
    end else if (barrier_demote) begin
      demote_warp = warp_onehot_index(barrier_victim);
    end else begin
      demote_warp = warp_onehot_index(victim);
    end
  end

  // Slot flushes: demotion and halt write back, exit and kill drop
  logic      [WARPS-1:0] flush_request;
  logic                  flush_valid_q;
  rfc_slot_t             flush_slot_q;
  logic                  flush_drop_q;
  logic                  flush_next;
  warp_t                 flush_pick;
  warp_t                 flushed_warp;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      flush_request[w] = has_slot[w] && !flush_busy[w] && short_idle[w]
                       && ((is_active[w] && (demoting[w] || halt_state == HALT_FLUSH))
                           || pool[w] == POOL_EXITING);
    end
  end

  assign flush_next   = (!flush_valid_q || slot.flush_ready) && (flush_request != '0);
  assign flush_pick   = first_warp(flush_request);
  assign flushed_warp = slot_owner[slot.flush_done_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
    end else if (!flush_valid_q || slot.flush_ready) begin
      flush_valid_q <= flush_next;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_next) begin
      flush_slot_q <= slot_of[flush_pick];
      flush_drop_q <= pool[flush_pick] == POOL_EXITING;
    end
  end

  // A result that issued behind a faulting address check can reach W in the
  // cycle after the check, one cycle before warp_killed at the earliest. The
  // RFC drops results of a stopped warp, so none of them is written.
  assign slot.discard = stopped;

  assign slot.flush_valid = flush_valid_q;
  assign slot.flush_slot  = flush_slot_q;
  assign slot.flush_drop  = flush_drop_q;

  // Slot assignment
  logic      assign_valid_q;
  rfc_slot_t assign_slot_q;
  warp_t     assign_warp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assign_valid_q <= 1'b0;
      slot_used <= '0;
    end else begin
      assign_valid_q <= take_slot;
      if (slot.flush_done) begin
        slot_used[slot.flush_done_slot] <= 1'b0;
      end
      if (take_slot) begin
        slot_used[free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_slot) begin
      assign_slot_q <= free_slot;
      assign_warp_q <= slot_warp;
      slot_owner[free_slot] <= slot_warp;
    end
  end

  assign slot.assign_valid = assign_valid_q;
  assign slot.assign_slot  = assign_slot_q;
  assign slot.assign_warp  = assign_warp_q;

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halt_state <= HALT_RUN;
    end else if (!ctx.halt_req) begin
      halt_state <= HALT_RUN;
    end else begin
      unique case (halt_state)
        HALT_RUN:  halt_state <= HALT_DRAIN;
        HALT_DRAIN: begin
          if (all_drained) begin
            halt_state <= HALT_FLUSH;
          end
        end
        HALT_FLUSH: begin
          if (is_active == '0 && flush_busy == '0) begin
            halt_state <= HALT_DONE;
          end
        end
        HALT_DONE: halt_state <= HALT_DONE;
        default:   halt_state <= HALT_RUN;
      endcase
    end
  end

  assign dbg.halted = halt_state == HALT_DONE;

  // Illegal instruction fault, reported once per warp
  logic  illegal_valid;
  warp_t illegal_warp;

  assign illegal_valid = illegal_head != '0;
  assign illegal_warp  = first_warp(illegal_head);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault.valid <= 1'b0;
    end else begin
      fault.valid <= illegal_valid;
    end
  end

  function automatic logic [4:0] lowest_lane(mask_t mask);
    logic [4:0] lane;
    lane = '0;
    for (int i = THREADS - 1; i >= 0; i--) begin
      if (mask[i]) begin
        lane = 5'(i);
      end
    end
    return lane;
  endfunction

  always_ff @(posedge clk) begin
    if (illegal_valid) begin
      fault.pc   <= ibuf.head[illegal_warp].pc;
      fault.lane <= lowest_lane(simt.active_mask[illegal_warp]);
      fault.warp <= illegal_warp;
    end
  end

  assign fault.cause = FAULT_ILLEGAL;
  assign fault.warp_valid = 1'b1;

  // Per-warp counters and issue blocks
  logic [WARPS-1:0] launch_hit;

  always_comb begin
    launch_hit = '0;
    if (launch.valid) begin
      launch_hit[launch.warp] = 1'b1;
    end
  end

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    logic check_long_hit;
    logic done_long_hit;
    logic stop_hit;

    assign check_long_hit = check_hit[w] && lsu.check_long;
    assign done_long_hit = done_lsu[w] && lsu.done_long;
    assign stop_hit = (check_hit[w] && lsu.check_fault)
                    || (illegal_valid && illegal_warp == warp_t'(w));

    // In-flight counts. A memory instruction whose completion writes no
    // register through write-back (global load, atomic, fence, store, fault)
    // moves to the long count at its address check and leaves it when the
    // load-store unit marks its completion, so the rest is exactly the work
    // that can still read or write the warp's RFC slot.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inflight[w] <= '0;
        lsu_inflight[w] <= '0;
        long_inflight[w] <= '0;
      end else begin
        inflight[w] <= inflight[w] + count_t'(picked[w]) - count_t'(done_count[w]);
        lsu_inflight[w] <= lsu_inflight[w] + count_t'(issue_lsu[w]) - count_t'(done_lsu[w]);
        long_inflight[w] <= long_inflight[w] + count_t'(check_long_hit) - count_t'(done_long_hit);
      end
    end

    // Issue blocks
    always_ff @(posedge clk) begin
      if (!rst_n || launch_hit[w]) begin
        ctrl_pending[w] <= 1'b0;
        check_pending[w] <= 1'b0;
        csr_pending[w] <= 1'b0;
        fence_pending[w] <= 1'b0;
        stopped[w] <= 1'b0;
        behind[w] <= '0;
        mem_open[w] <= 1'b0;
        seq[w] <= '0;
      end else begin
        if (issue_ctrl[w]) begin
          ctrl_pending[w] <= 1'b1;
        end else if (resolve_hit[w]) begin
          ctrl_pending[w] <= 1'b0;
        end

        if (issue_mem[w]) begin
          check_pending[w] <= 1'b1;
        end else if (check_hit[w]) begin
          check_pending[w] <= 1'b0;
        end

        if (check_hit[w]) begin
          behind[w] <= '0;
        end else if (picked[w] && check_pending[w]) begin
          behind[w] <= behind[w] + 1'b1;
        end

        if (issue_lsu[w]) begin
          mem_open[w] <= 1'b1;
        end else if (check_hit[w]) begin
          mem_open[w] <= 1'b0;
        end

        if (issue_csr[w]) begin
          csr_pending[w] <= 1'b1;
        end else if (inflight[w] == '0) begin
          csr_pending[w] <= 1'b0;
        end

        if (issue_fence[w]) begin
          fence_pending[w] <= 1'b1;
        end else if (lsu_inflight[w] == '0) begin
          fence_pending[w] <= 1'b0;
        end

        if (stop_hit) begin
          stopped[w] <= 1'b1;
        end

        if (picked[w]) begin
          seq[w] <= seq[w] + 1'b1;
        end
      end
    end

    // Wait counters
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_issue[w]  <= '0;
        ready_wait[w]   <= '0;
        resident[w]     <= '0;
        promotable_q[w] <= 1'b0;
      end else begin
        promotable_q[w] <= promotable[w];

        if (picked[w] || !is_active[w]) begin
          since_issue[w] <= '0;
        end else if (32'(since_issue[w]) < STARVE_CYCLES) begin
          since_issue[w] <= since_issue[w] + 1'b1;
        end

        if (!promotable[w]) begin
          ready_wait[w] <= '0;
        end else if (32'(ready_wait[w]) < STARVE_CYCLES) begin
          ready_wait[w] <= ready_wait[w] + 1'b1;
        end

        if (!is_active[w]) begin
          resident[w] <= '0;
        end else if (32'(resident[w]) < STARVE_CYCLES) begin
          resident[w] <= resident[w] + 1'b1;
        end
      end
    end
  end

  // Memory-bound work in flight: every memory instruction from its pick to
  // its address check, and every instruction picked behind it. A check
  // releases the instruction and the work behind it at once. A pick in the
  // cycle of its warp's check is not counted, because that check releases
  // what it would wait for. The picks are registered per lane before they
  // are added, to keep the adder off the grant.
  logic [ISSUE_W-1:0] mem_picked;
  logic               mem_release;
  mem_count_t         mem_released;

  // Each lane's bit is an OR reduction over the warps, because an
  // accumulating loop maps to a chain of 48 gates.
  always_comb begin
    logic [WARPS-1:0] mem_pick;
    logic [WARPS-1:0] fp_head;
    for (int w = 0; w < WARPS; w++) begin
      mem_pick[w] = picked[w] && (ibuf.head[w].unit == UNIT_LSU
                                  || (check_pending[w] && !check_hit[w]));
      fp_head[w] = ibuf.head[w].unit == UNIT_FPU;
    end
    mem_picked = '0;
    if (ISSUE_W > 1) begin
      mem_picked[0] = |(mem_pick & ~fp_head);
      mem_picked[ISSUE_W-1] = |(mem_pick & fp_head);
    end else begin
      mem_picked[0] = |mem_pick;
    end
    mem_release  = lsu.check_valid && mem_open[lsu.check_warp];
    mem_released = mem_release ? mem_count_t'(behind[lsu.check_warp]) + 1'b1 : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_count <= '0;
      mem_picked_q <= '0;
    end else begin
      mem_count <= mem_count + mem_recent - mem_released;
      mem_picked_q <= mem_picked;
    end
  end

  // Pools and slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WARPS; w++) begin
        pool[w] <= POOL_FREE;
      end
      demoting   <= '0;
      has_slot   <= '0;
      flush_busy <= '0;
    end else begin
      // Demoting warps without a slot go straight back to pending
      for (int w = 0; w < WARPS; w++) begin
        if (is_active[w] && !has_slot[w]
            && ((demoting[w] && short_idle[w]) || halt_state == HALT_FLUSH)) begin
          pool[w] <= POOL_PENDING;
          demoting[w] <= 1'b0;
        end
      end

      // Promotion
      if (promote_valid) begin
        pool[promote_warp] <= POOL_ACTIVE;
        demoting[promote_warp] <= 1'b0;
      end
      if (take_slot) begin
        has_slot[slot_warp] <= 1'b1;
        slot_of[slot_warp]  <= free_slot;
      end

      // Demotion start
      if (demote_valid) begin
        demoting[demote_warp] <= 1'b1;
      end

      // Flush request and completion
      if (flush_next) begin
        flush_busy[flush_pick] <= 1'b1;
      end
      if (slot.flush_done) begin
        has_slot[flushed_warp]   <= 1'b0;
        flush_busy[flushed_warp] <= 1'b0;
        if (pool[flushed_warp] == POOL_ACTIVE) begin
          pool[flushed_warp] <= POOL_PENDING;
          demoting[flushed_warp] <= 1'b0;
        end
      end

      // Exit and kill
      for (int w = 0; w < WARPS; w++) begin
        if ((exit_hit[w] || kill_hit[w]) && pool[w] != POOL_FREE) begin
          pool[w] <= POOL_EXITING;
          demoting[w] <= 1'b0;
        end
      end
      if (finish_valid) begin
        pool[finish_warp] <= POOL_FREE;
      end

      // Launch
      if (launch.valid) begin
        pool[launch.warp] <= POOL_PENDING;
        demoting[launch.warp] <= 1'b0;
      end
    end
  end

  assign ibuf.active = is_active;

  // Counters
  logic [1:0] used;

  always_comb begin
    used = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      used = used + 2'(pick_valid[s]);
    end
  end

  assign count.issue_used = used;
  assign count.issue_idle = 2'(ISSUE_W) - used;
  assign count.demotion   = demote_valid;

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

  assign count.fma_issue = fma_issued;

endmodule
