// Pool conservation and progress of aby_sched against a free environment
module aby_sched_formal
  import aby_pkg::*;
#(
    parameter int unsigned DONE_DELAY = 8,
    parameter int unsigned FLUSH_DELAY = 8
) (
    input logic clk,
    input logic rst_n,

    // Control unit
    input kparam_t                         kparam,
    input logic                            kernel_start,
    input logic                            kernel_active,
    input logic      [        WARPS-1:0]   warp_valid,
    input cta_t      [        WARPS-1:0]   warp_cta,
    input logic                            kill_valid,
    input cta_t                            kill_cta,
    input logic                            rfc_bypass,
    input logic      [ACTIVE_LIMIT_W-1:0]  active_limit,
    input logic                            halt_req,
    input logic                            launch_valid,
    input warp_t                           launch_warp,

    // Fetch, SIMT control and the load-store unit
    input logic      [        WARPS-1:0]   head_valid,
    input uop_t      [        WARPS-1:0]   head,
    input mask_t     [        WARPS-1:0]   active_mask,
    input logic                            resolve_valid,
    input warp_t                           resolve_warp,
    input logic      [        WARPS-1:0]   bar_wait,
    input logic                            exit_valid,
    input warp_t                           exit_warp,
    input logic                            check_valid,
    input warp_t                           check_warp,
    input logic                            check_fault,
    input logic                            check_long,
    input logic                            done_long,
    input warp_t                           done_long_warp,
    input logic                            done_kind_long,
    input logic                            mark_valid,
    input warp_t                           mark_warp,
    input reg_t                            mark_rd,

    // Register path
    input logic      [      ISSUE_W-1:0]   issue_ready,
    input logic      [              3:0]   done_valid,
    input warp_t     [              3:0]   done_warp,
    input reg_t      [              3:0]   done_rd,
    input logic      [              3:0]   done_rd_en,
    input logic      [        WARPS-1:0]   wq_busy,
    input logic                            flush_end
);

  aby_ctx_if ctx ();
  aby_launch_if launch ();
  aby_ibuf_if ibuf ();
  aby_simt_if simt ();
  aby_issue_if issue ();
  aby_done_if done ();
  aby_slot_if slot ();
  aby_lsu_sched_if lsu ();
  aby_wq_if wq ();
  aby_fault_if fault ();
  aby_count_if count ();
  aby_debug_if dbg ();

  // Environment drive
  assign ctx.kparam = kparam;
  assign ctx.kernel_start = kernel_start;
  assign ctx.kernel_active = kernel_active;
  assign ctx.warp_valid = warp_valid;
  assign ctx.warp_cta = warp_cta;
  assign ctx.warp_index = '0;
  assign ctx.cta_id = '0;
  assign ctx.cta_smem_base = '0;
  assign ctx.kill_valid = kill_valid;
  assign ctx.kill_cta = kill_cta;
  assign ctx.rfc_bypass = rfc_bypass;
  assign ctx.active_limit = active_limit;
  assign ctx.halt_req = halt_req;
  assign launch.valid = launch_valid;
  assign launch.warp = launch_warp;
  assign launch.cta = '0;
  assign launch.pc = '0;
  assign launch.mask = '1;
  assign ibuf.head_valid = head_valid;
  assign ibuf.head = head;
  assign simt.active_mask = active_mask;
  assign simt.resolve_valid = resolve_valid;
  assign simt.resolve_warp = resolve_warp;
  assign simt.bar_wait = bar_wait;
  assign simt.exit_valid = exit_valid;
  assign simt.exit_warp = exit_warp;
  assign lsu.check_valid = check_valid;
  assign lsu.check_warp = check_warp;
  assign lsu.check_fault = check_fault;
  assign lsu.check_long = check_long;
  assign lsu.done_long = done_long;
  assign lsu.done_long_warp = done_long_warp;
  assign lsu.mark_valid = mark_valid;
  assign lsu.mark_warp = mark_warp;
  assign lsu.mark_rd = mark_rd;
  assign issue.ready = issue_ready;
  assign done.valid = done_valid;
  assign done.warp = done_warp;
  assign done.rd = done_rd;
  assign done.rd_en = done_rd_en;
  assign wq.busy = wq_busy;

  aby_sched u_sched (
      .clk   (clk),
      .rst_n (rst_n),
      .ctx   (ctx.unit),
      .launch(launch.sched),
      .ibuf  (ibuf.sched),
      .simt  (simt.sched),
      .issue (issue.src),
      .done  (done.sched),
      .slot  (slot.sched),
      .lsu   (lsu.sched),
      .wq    (wq.sched),
      .fault (fault.src),
      .count (count.sched),
      .dbg   (dbg.sched)
  );

  // RFC side of the slot interface: one flush at a time, done a cycle after
  // the walk ends
  logic      flush_busy;
  rfc_slot_t flush_slot;
  logic      flush_done_q;
  rfc_slot_t flush_done_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_busy   <= 1'b0;
      flush_done_q <= 1'b0;
    end else begin
      flush_done_q <= 1'b0;
      if (slot.flush_valid && slot.flush_ready) begin
        flush_busy <= 1'b1;
        flush_slot <= slot.flush_slot;
      end else if (flush_busy && flush_end) begin
        flush_busy        <= 1'b0;
        flush_done_q      <= 1'b1;
        flush_done_slot_q <= flush_slot;
      end
    end
  end

  assign slot.flush_ready     = !flush_busy;
  assign slot.flush_done      = flush_done_q;
  assign slot.flush_done_slot = flush_done_slot_q;

  // Reset once, at the start
  logic first_cycle = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    assume (first_cycle != rst_n);
  end

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] PENDING = 2'd1;
  localparam logic [1:0] ACTIVE = 2'd2;
  localparam logic [1:0] EXITING = 2'd3;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned TIMER_W = 12;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [TIMER_W-1:0] timer_t;

  // Control unit view: a warp slot is resident from launch to its reported end
  logic [WARPS-1:0] resident;
  logic [WARPS-1:0] killed;
  logic [ACTIVE_LIMIT_W-1:0] limit_q;
  logic bypass_q;
  cta_t [WARPS-1:0] cta_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resident <= '0;
      killed <= '0;
    end else begin
      if (launch.done_valid) begin
        resident[launch.done_warp] <= 1'b0;
      end
      for (int w = 0; w < WARPS; w++) begin
        if (kill_valid && warp_cta[w] == kill_cta && resident[w]) begin
          killed[w] <= 1'b1;
        end
      end
      if (launch_valid) begin
        resident[launch_warp] <= 1'b1;
        killed[launch_warp] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    limit_q <= active_limit;
    bypass_q <= rfc_bypass;
    cta_q <= warp_cta;
  end

  // The control unit raises warp_killed in the cycle of kill_valid
  logic [WARPS-1:0] kill_now;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      kill_now[w] = kill_valid && warp_cta[w] == kill_cta && resident[w];
    end
  end

  assign ctx.warp_killed = killed | kill_now;

  // Launch into a free slot. Limit, bypass and CTA numbers change only while
  // nothing is resident.
  always_comb begin
    if (rst_n) begin
      assume (!launch_valid || !resident[launch_warp]);
      assume (first_cycle || resident == '0 || (active_limit == limit_q && rfc_bypass == bypass_q));
      for (int w = 0; w < WARPS; w++) begin
        assume (first_cycle || !resident[w] || warp_cta[w] == cta_q[w]);
      end
    end
  end

  // Instructions accepted by the register path, their address checks and
  // completions
  logic [ISSUE_W-1:0] issue_fire;
  count_t [WARPS-1:0] outstanding;
  count_t [WARPS-1:0] lsu_outstanding;
  count_t [WARPS-1:0][3:0] unit_outstanding;
  count_t [WARPS-1:0] unchecked;
  count_t [WARPS-1:0] long_outstanding;
  count_t [WARPS-1:0] long_unfinished;
  logic [WARPS-1:0][2:0] long_balance;
  logic [WARPS-1:0][2:0] done_count;

  always_comb begin
    for (int s = 0; s < ISSUE_W; s++) begin
      issue_fire[s] = issue.valid[s] && issue.ready[s];
    end
    for (int w = 0; w < WARPS; w++) begin
      done_count[w] = '0;
      for (int p = 0; p < 4; p++) begin
        done_count[w] = done_count[w] + 3'(done_valid[p] && done_warp[p] == warp_t'(w));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      lsu_outstanding <= '0;
      unchecked <= '0;
      long_outstanding <= '0;
      long_unfinished <= '0;
      long_balance <= '0;
      unit_outstanding <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        count_t issued;
        count_t issued_lsu;
        count_t issued_mem;
        issued = '0;
        issued_lsu = '0;
        issued_mem = '0;
        for (int s = 0; s < ISSUE_W; s++) begin
          if (issue_fire[s] && issue.inst[s].warp == warp_t'(w)) begin
            issued = issued + 1'b1;
            if (issue.inst[s].uop.unit == UNIT_LSU) begin
              issued_lsu = issued_lsu + 1'b1;
            end
            if (issue.inst[s].uop.is_mem) begin
              issued_mem = issued_mem + 1'b1;
            end
          end
        end
        outstanding[w] <= outstanding[w] + issued - count_t'(done_count[w]);
        lsu_outstanding[w] <= lsu_outstanding[w] + issued_lsu
                            - count_t'(done_valid[3] && done_warp[3] == warp_t'(w));
        unchecked[w] <= unchecked[w] + issued_mem - count_t'(check_valid && check_warp == warp_t'(w));
        long_outstanding[w] <= long_outstanding[w]
                             + count_t'(check_valid && check_long && check_warp == warp_t'(w))
                             - count_t'(done_long && done_long_warp == warp_t'(w));
        long_unfinished[w] <= long_unfinished[w]
                            + count_t'(check_valid && check_long && check_warp == warp_t'(w))
                            - count_t'(done_valid[3] && done_kind_long && done_warp[3] == warp_t'(w));
        long_balance[w] <= long_balance[w]
                         + 3'(done_valid[3] && done_kind_long && done_warp[3] == warp_t'(w))
                         - 3'(done_long && done_long_warp == warp_t'(w));
        for (int p = 0; p < 4; p++) begin
          logic unit_issued;
          unit_issued = 1'b0;
          for (int s = 0; s < ISSUE_W; s++) begin
            if (issue_fire[s] && issue.inst[s].warp == warp_t'(w)
                && int'(issue.inst[s].uop.unit) == p) begin
              unit_issued = 1'b1;
            end
          end
          unit_outstanding[w][p] <= unit_outstanding[w][p] + count_t'(unit_issued)
                                  - count_t'(done_valid[p] && done_warp[p] == warp_t'(w));
        end
      end
    end
  end

  // A completion belongs to an accepted instruction, a check to an unchecked
  // memory instruction, and a memory instruction completes after its check.
  // A load-store completion is long (done_kind_long) exactly when its
  // instruction was checked with check_long, and long_balance holds the long
  // completions whose report on done_long is still to come.
  count_t lsu_checked;
  count_t lsu_checked_short;

  assign lsu_checked = lsu_outstanding[done_warp[3]] - unchecked[done_warp[3]];
  assign lsu_checked_short = lsu_checked - long_unfinished[done_warp[3]];

  always_comb begin
    if (rst_n) begin
      assume (!check_valid || unchecked[check_warp] != '0);
      for (int p = 0; p < 4; p++) begin
        assume (!done_valid[p] || unit_outstanding[done_warp[p]][p] != '0);
      end
      assume (!done_valid[3] || lsu_outstanding[done_warp[3]] > unchecked[done_warp[3]]);
      assume (!(done_valid[3] && done_kind_long) || long_unfinished[done_warp[3]] != '0);
      assume (!(done_valid[3] && !done_kind_long) || lsu_checked_short != '0);
      // Long report in the cycle of its completion or the next
      assume (!done_long || long_balance[done_long_warp] == 3'd1
              || (done_valid[3] && done_kind_long && done_warp[3] == done_long_warp));
      for (int w = 0; w < WARPS; w++) begin
        assume (long_balance[w] != 3'd1 || (done_long && done_long_warp == warp_t'(w)));
      end
      for (int w = 0; w < WARPS; w++) begin
        assume (outstanding[w] != '1);
      end
    end
  end

  // Decoded heads: memory instructions go to the load-store unit
  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      assume (!head[w].is_mem || head[w].unit == UNIT_LSU);
      assume (head[w].unit inside {UNIT_ALU, UNIT_FPU, UNIT_DIV, UNIT_LSU});
    end
  end

  // A buffer head stays until it is popped. Only a launch or a redirect after
  // a control instruction replaces it.
  logic [WARPS-1:0] head_valid_q;
  uop_t [WARPS-1:0] head_q;
  logic [WARPS-1:0] head_free_q;

  always_ff @(posedge clk) begin
    head_valid_q <= head_valid;
    head_q <= head;
    for (int w = 0; w < WARPS; w++) begin
      head_free_q[w] <= !rst_n || (launch_valid && launch_warp == warp_t'(w))
                      || u_sched.ctrl_pending[w];
      for (int s = 0; s < ISSUE_W; s++) begin
        if (ibuf.pop_valid[s] && ibuf.pop_warp[s] == warp_t'(w)) begin
          head_free_q[w] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !first_cycle) begin
      for (int w = 0; w < WARPS; w++) begin
        assume (!head_valid_q[w] || head_free_q[w] || (head_valid[w] && head[w] == head_q[w]));
      end
    end
  end

  // Pools one cycle ago
  logic [WARPS-1:0][1:0] pool_q;
  logic [WARPS-1:0] launch_q;
  logic [WARPS-1:0] promote_q;
  logic [WARPS-1:0] leave_q;
  logic [WARPS-1:0] finish_q;
  logic [WARPS-1:0] back_q;
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    for (int w = 0; w < WARPS; w++) begin
      pool_q[w] <= u_sched.pool[w];
      launch_q[w] <= launch_valid && launch_warp == warp_t'(w);
      promote_q[w] <= u_sched.promote_valid && u_sched.promote_warp == warp_t'(w);
      leave_q[w] <= u_sched.exit_hit[w] || u_sched.kill_hit[w];
      finish_q[w] <= u_sched.finish_valid && u_sched.finish_warp == warp_t'(w);
      back_q[w] <= u_sched.demoting[w] || u_sched.halt_state == 2'd2 || u_sched.flush_busy[w];
    end
  end

  // A pending warp that could be promoted in the previous cycle and was not
  logic demand_q;

  always_ff @(posedge clk) begin
    demand_q <= rst_n && (u_sched.promote_request & ~u_sched.promote_touch) != '0;
  end

// The pool task proves these facts. The bound tasks assume them, which is
// sound because their environment only narrows that of the pool task.
`ifdef ABY_FORMAL_POOL
`define ABY_POOL_FACT assert
`elsif ABY_FORMAL_ISSUE
`define ABY_POOL_FACT assume
`elsif ABY_FORMAL_PROGRESS
`define ABY_POOL_FACT assume
`endif

`ifdef ABY_POOL_FACT
  // Pool conservation
  for (genvar w = 0; w < WARPS; w++) begin : g_pool
    logic launched;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        launched <= 1'b0;
      end else begin
        if (u_sched.finish_valid && u_sched.finish_warp == warp_t'(w)) begin
          launched <= 1'b0;
        end
        if (launch_valid && launch_warp == warp_t'(w)) begin
          launched <= 1'b1;
        end
      end
    end

    wire in_pool = u_sched.pool[w] != FREE;
    wire moved = rst_q && pool_q[w] != u_sched.pool[w];

    launched_in_one_pool: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      launched == in_pool);

    launched_is_resident: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !launched || resident[w]);

    enters_by_launch: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !(moved && pool_q[w] == FREE) || launch_q[w]);

    active_by_promotion: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !(moved && u_sched.pool[w] == ACTIVE) || (pool_q[w] == PENDING && promote_q[w]));

    pending_by_demotion: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !(moved && u_sched.pool[w] == PENDING) || pool_q[w] == FREE
      || (pool_q[w] == ACTIVE && back_q[w]));

    exiting_by_exit_or_kill: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !(moved && u_sched.pool[w] == EXITING) || leave_q[w]);

    leaves_by_finish: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !(moved && u_sched.pool[w] == FREE) || (pool_q[w] == EXITING && finish_q[w]));

    finish_drained: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !(u_sched.finish_valid && u_sched.finish_warp == warp_t'(w))
      || (u_sched.pool[w] == EXITING && !u_sched.has_slot[w] && u_sched.inflight[w] == '0
          && !wq_busy[w]));

    flushing_holds_slot: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !u_sched.flush_busy[w] || u_sched.has_slot[w]);

    slot_only_when_active: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !u_sched.has_slot[w] || u_sched.pool[w] == ACTIVE || u_sched.pool[w] == EXITING);

    slot_in_use: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !u_sched.has_slot[w] || (u_sched.slot_used[u_sched.slot_of[w]]
                               && u_sched.slot_owner[u_sched.slot_of[w]] == warp_t'(w)));

    issue_from_active: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !u_sched.picked[w] || (u_sched.pool[w] == ACTIVE && !u_sched.demoting[w]));

    // No issue from a flush request to flush_done, and no request while work
    // of the warp is between issue and W
    issue_not_flushing: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !u_sched.picked[w] || !u_sched.flush_busy[w]);

    flush_request_idle: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !(u_sched.flush_next && u_sched.flush_pick == warp_t'(w))
      || (u_sched.short_idle[w] && !u_sched.picked[w]));

    // A warp at a barrier is demoted for its own fence or long-latency head,
    // for a pending warp that finds the pool full, or when forced out
    barrier_demotion_has_demand: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      !(u_sched.demote_valid && u_sched.demote_warp == warp_t'(w) && bar_wait[w]
        && !u_sched.demote_want[w])
      || u_sched.force_demote
      || (demand_q && u_sched.active_count >= u_sched.active_limit));

    // The scheduler's counts agree with the instructions it handed out
    wire held = issue.valid[0] && issue.inst[0].warp == warp_t'(w);
    wire held_lsu = held && issue.inst[0].uop.unit == UNIT_LSU;

    inflight_counts_issued: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      u_sched.inflight[w] == outstanding[w] + count_t'(held));

    lsu_counts_issued: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      u_sched.lsu_inflight[w] == lsu_outstanding[w] + count_t'(held_lsu));

    wire [COUNT_W+1:0] unit_sum = (COUNT_W + 2)'(unit_outstanding[w][0])
                                + (COUNT_W + 2)'(unit_outstanding[w][1])
                                + (COUNT_W + 2)'(unit_outstanding[w][2])
                                + (COUNT_W + 2)'(unit_outstanding[w][3]);

    unit_counts_add_up: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      unit_sum == (COUNT_W + 2)'(outstanding[w]) && lsu_outstanding[w] == unit_outstanding[w][3]);

    long_counts_checked: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      unchecked[w] <= lsu_outstanding[w]
      && long_unfinished[w] <= lsu_outstanding[w] - unchecked[w]
      && long_outstanding[w] == long_unfinished[w] + count_t'(long_balance[w])
      && long_balance[w] <= 3'd1
      && u_sched.long_inflight[w] == long_outstanding[w]);
  end

  // One owner per RFC slot in use
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_slot
    logic [2:0] owners;

    always_comb begin
      owners = '0;
      for (int w = 0; w < WARPS; w++) begin
        owners = owners + 3'(u_sched.has_slot[w] && u_sched.slot_of[w] == rfc_slot_t'(s));
      end
    end

    slot_one_owner: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      owners == 3'(u_sched.slot_used[s]));
  end

  active_within_limit: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
    u_sched.active_count <= u_sched.active_limit);

  // A flush in any of its three phases (requested, walking, done) names a
  // slot whose owner holds it and is marked as flushing
  warp_t request_owner;
  warp_t walk_owner;
  warp_t done_owner;

  assign request_owner = u_sched.slot_owner[u_sched.flush_slot_q];
  assign walk_owner = u_sched.slot_owner[flush_slot];
  assign done_owner = u_sched.slot_owner[flush_done_slot_q];

  flush_request_owned: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
    !u_sched.flush_valid_q || (u_sched.has_slot[request_owner]
                               && u_sched.slot_of[request_owner] == u_sched.flush_slot_q
                               && u_sched.flush_busy[request_owner]));

  flush_walk_owned: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
    !flush_busy || (u_sched.has_slot[walk_owner] && u_sched.slot_of[walk_owner] == flush_slot
                    && u_sched.flush_busy[walk_owner]));

  flush_done_owned: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
    !flush_done_q || (u_sched.has_slot[done_owner] && u_sched.slot_of[done_owner] == flush_done_slot_q
                      && u_sched.flush_busy[done_owner]));

  // The greedy warp is held as a one-hot, and a greedy grant is that vector
  // unmasked, so two bits in it would issue two warps at once
  for (genvar s = 0; s < ISSUE_W; s++) begin : g_greedy
    wire [WARPS-1:0] last_pick = u_sched.u_issue.last_onehot[s];

    greedy_one_hot: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
      (last_pick & (last_pick - 1'b1)) == '0);
  end

  issue_decoded: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
    !issue.valid[0] || (issue.inst[0].uop.unit inside {UNIT_ALU, UNIT_FPU, UNIT_DIV, UNIT_LSU}
                        && (!issue.inst[0].uop.is_mem || issue.inst[0].uop.unit == UNIT_LSU)));

  // Each age order is strict and total, so at most one warp is the oldest
  logic ages_ordered;

  always_comb begin
    ages_ordered = 1'b1;
    for (int i = 0; i < WARPS; i++) begin
      for (int j = 0; j < WARPS; j++) begin
        if (i == j) begin
          ages_ordered &= !u_sched.launch_older[i][j] && !u_sched.active_older[i][j]
                        && !u_sched.ready_older[i][j] && !u_sched.issue_older[i][j];
        end else begin
          ages_ordered &= (u_sched.launch_older[i][j] != u_sched.launch_older[j][i])
                        && (u_sched.active_older[i][j] != u_sched.active_older[j][i])
                        && (u_sched.ready_older[i][j] != u_sched.ready_older[j][i])
                        && (u_sched.issue_older[i][j] != u_sched.issue_older[j][i]);
        end
        for (int k = 0; k < WARPS; k++) begin
          ages_ordered &= !(u_sched.launch_older[i][j] && u_sched.launch_older[j][k]
                            && !u_sched.launch_older[i][k])
                        && !(u_sched.active_older[i][j] && u_sched.active_older[j][k]
                             && !u_sched.active_older[i][k])
                        && !(u_sched.ready_older[i][j] && u_sched.ready_older[j][k]
                             && !u_sched.ready_older[i][k])
                        && !(u_sched.issue_older[i][j] && u_sched.issue_older[j][k]
                             && !u_sched.issue_older[i][k]);
        end
      end
    end
  end

  age_orders_strict: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n) ages_ordered);

  flush_phases_apart: `ABY_POOL_FACT property (@(posedge clk) disable iff (!rst_n)
    !(flush_busy && u_sched.flush_valid_q && flush_slot == u_sched.flush_slot_q)
    && !(flush_busy && flush_done_q && flush_slot == flush_done_slot_q)
    && !(flush_done_q && u_sched.flush_valid_q && flush_done_slot_q == u_sched.flush_slot_q));
`endif

  // Progress bounds of the checker, with T = 64 and A the active limit in
  // force. The promotion wait here counts drain cycles too, which the checker
  // leaves out, because the fair environment bounds every drain.
  localparam int unsigned STARVE_CYCLES = 64;

  timer_t issue_bound;
  timer_t promote_bound;

  assign issue_bound = timer_t'(STARVE_CYCLES + 32'(u_sched.active_limit) - 1);
  assign promote_bound = timer_t'(STARVE_CYCLES * (WARPS + 1) + 8 * WARPS
                                  + 3 * 32'(u_sched.active_limit));

  for (genvar w = 0; w < WARPS; w++) begin : g_bound
    timer_t ready_cycles;
    timer_t pending_cycles;

    always_ff @(posedge clk) begin
      if (!rst_n || !u_sched.can_issue[w] || u_sched.picked[w]) begin
        ready_cycles <= '0;
      end else if (u_sched.waiting[w] && ready_cycles != '1) begin
        ready_cycles <= ready_cycles + 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n || !u_sched.promotable[w] || u_sched.halting) begin
        pending_cycles <= '0;
      end else if (pending_cycles != '1) begin
        pending_cycles <= pending_cycles + 1'b1;
      end
    end

`ifdef ABY_FORMAL_ISSUE
    issue_within_bound: assert property (@(posedge clk) disable iff (!rst_n)
      ready_cycles <= issue_bound);

    // Before the starvation limit a warp has waited no longer than it has
    // gone without issuing
    ready_within_since_issue: assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_sched.since_issue[w]) >= STARVE_CYCLES
      || ready_cycles <= timer_t'(u_sched.since_issue[w]));

    since_issue_saturates: assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_sched.since_issue[w]) <= STARVE_CYCLES);

    // Once overdue, a warp waits only for the overdue warps that issued less
    // recently. Each of them is active and leaves that set when it is picked,
    // and no warp joins it without the warp itself being picked.
    timer_t older_active;

    always_comb begin
      older_active = '0;
      for (int x = 0; x < WARPS; x++) begin
        older_active += timer_t'(u_sched.issue_older[w][x] && u_sched.pool[x] == ACTIVE);
      end
    end

    overdue_wait_counts_older: assert property (@(posedge clk) disable iff (!rst_n)
      u_sched.pool[w] != ACTIVE || ready_cycles + older_active <= issue_bound);
`endif

  end


`ifdef ABY_FORMAL_PROGRESS
  // Fair environment for the promotion bound: every warp with work in flight
  // sees a completion, a pending check is answered, a held issue is taken and
  // a flush ends, each within its delay. A warp also holds at most
  // IN_FLIGHT_MAX instructions, which the design itself does not bound, so
  // the proved bound covers only warps with that much work in flight.
  localparam int unsigned IN_FLIGHT_MAX = 15;
  localparam int unsigned DELAY_W = 4;

  typedef logic [DELAY_W-1:0] delay_t;

  delay_t [WARPS-1:0] done_wait;
  delay_t [WARPS-1:0] check_wait;
  delay_t             issue_wait;
  delay_t             flush_wait;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_wait  <= '0;
      check_wait <= '0;
      issue_wait <= '0;
      flush_wait <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        done_wait[w] <= (outstanding[w] == '0 || done_count[w] != '0) ? '0 : done_wait[w] + 1'b1;
        check_wait[w] <= (unchecked[w] == '0 || (check_valid && check_warp == warp_t'(w))) ? '0
                       : check_wait[w] + 1'b1;
      end
      issue_wait <= (!issue.valid[0] || issue.ready[0]) ? '0 : issue_wait + 1'b1;
      flush_wait <= (!flush_busy || flush_end) ? '0 : flush_wait + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      for (int w = 0; w < WARPS; w++) begin
        assume (done_wait[w] < delay_t'(DONE_DELAY));
        assume (check_wait[w] < delay_t'(DONE_DELAY));
        assume (outstanding[w] <= count_t'(IN_FLIGHT_MAX));
      end
      assume (issue_wait < delay_t'(DONE_DELAY));
      assume (flush_wait < delay_t'(FLUSH_DELAY));
    end
  end

  // Drain of a demoting warp. Until its short-latency work is done the rest
  // of the drain is at most DONE_DELAY cycles per instruction in flight, two
  // for one still held at issue. A flush request is taken within two cycles,
  // because the only other RFC slot can be ahead of it, and the flush then
  // waits for at most one walk besides its own.
  localparam int unsigned DRAIN_SHORT = DONE_DELAY * (IN_FLIGHT_MAX + 2);
  localparam int unsigned DRAIN_REQUEST = DRAIN_SHORT + 2;
  localparam int unsigned WALK_CYCLES = FLUSH_DELAY + 1;
  localparam int unsigned DRAIN_MAX = DRAIN_REQUEST + 2 * WALK_CYCLES + 2;

  logic   [WARPS-1:0] demote_on;
  timer_t [WARPS-1:0] demote_age;
  int                 short_left [WARPS];
  int                 flush_left [WARPS];

  always_ff @(posedge clk) begin
    for (int w = 0; w < WARPS; w++) begin
      if (!rst_n || !demote_on[w]) begin
        demote_age[w] <= '0;
      end else if (demote_age[w] != '1) begin
        demote_age[w] <= demote_age[w] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      logic held;
      logic queued;
      logic walking;
      logic ended;
      demote_on[w] = u_sched.pool[w] == ACTIVE && u_sched.demoting[w];
      held = issue.valid[0] && issue.inst[0].warp == warp_t'(w);
      short_left[w] = DONE_DELAY * (int'(outstanding[w]) + (held ? 2 : 0)) - int'(done_wait[w])
                    - (held ? int'(issue_wait) : 0);
      queued = u_sched.flush_valid_q && u_sched.flush_slot_q == u_sched.slot_of[w];
      walking = flush_busy && flush_slot == u_sched.slot_of[w];
      ended = flush_done_q && flush_done_slot_q == u_sched.slot_of[w];
      if (ended) begin
        flush_left[w] = 1;
      end else if (walking) begin
        flush_left[w] = WALK_CYCLES - int'(flush_wait);
      end else if (queued && flush_busy) begin
        flush_left[w] = 2 * WALK_CYCLES - int'(flush_wait);
      end else if (queued) begin
        flush_left[w] = WALK_CYCLES + 1;
      end else begin
        flush_left[w] = DRAIN_MAX + 1;
      end
    end
  end

  // Design review D3: a pool full of barrier waiters starts a demotion in the
  // cycle after a pending warp could have been promoted, whether or not that
  // warp has an instruction in its buffer
  logic full_of_waiters;

  always_comb begin
    full_of_waiters = u_sched.active_count >= u_sched.active_limit && !u_sched.halting;
    for (int w = 0; w < WARPS; w++) begin
      if (u_sched.pool[w] == ACTIVE && (!bar_wait[w] || u_sched.demoting[w]
                                        || ctx.warp_killed[w] || u_sched.stopped[w])) begin
        full_of_waiters = 1'b0;
      end
    end
  end

  barrier_makes_room: assert property (@(posedge clk) disable iff (!rst_n)
    !(demand_q && full_of_waiters) || u_sched.demote_valid);

  fair_timers_idle: assert property (@(posedge clk) disable iff (!rst_n)
    (issue.valid[0] || issue_wait == '0) && (flush_busy || flush_wait == '0));

  for (genvar w = 0; w < WARPS; w++) begin : g_drain
    done_timer_idle: assert property (@(posedge clk) disable iff (!rst_n)
      outstanding[w] != '0 || done_wait[w] == '0);

    demoting_is_active: assert property (@(posedge clk) disable iff (!rst_n)
      !u_sched.demoting[w] || u_sched.pool[w] == ACTIVE);

    killed_has_left: assert property (@(posedge clk) disable iff (!rst_n)
      !killed[w] || u_sched.pool[w] == EXITING || u_sched.pool[w] == FREE);

    flush_in_phase: assert property (@(posedge clk) disable iff (!rst_n)
      !u_sched.flush_busy[w] || flush_left[w] <= 2 * WALK_CYCLES);

    drain_short: assert property (@(posedge clk) disable iff (!rst_n)
      !demote_on[w] || u_sched.short_idle[w]
      || int'(demote_age[w]) + short_left[w] <= DRAIN_SHORT);

    // The budget holds while any work of the warp is in flight, long work
    // included, because a demoting warp takes no new work. short_idle drops
    // again in the cycle after a load-store completion, so drain_short alone
    // is not inductive.
    drain_budget: assert property (@(posedge clk) disable iff (!rst_n)
      !demote_on[w]
      || (outstanding[w] == '0 && !(issue.valid[0] && issue.inst[0].warp == warp_t'(w)))
      || int'(demote_age[w]) + short_left[w] <= DRAIN_SHORT);

    drain_request: assert property (@(posedge clk) disable iff (!rst_n)
      !demote_on[w] || !u_sched.short_idle[w] || u_sched.flush_busy[w]
      || demote_age[w] <= timer_t'(DRAIN_REQUEST));

    drain_flush: assert property (@(posedge clk) disable iff (!rst_n)
      !demote_on[w] || !u_sched.flush_busy[w]
      || int'(demote_age[w]) + flush_left[w] <= DRAIN_MAX);
  end

  // Places that will open for the pending warps: free places count as fully
  // drained, and each demoting warp brings one when its drain ends. We keep
  // the two longest-draining ones.
  localparam timer_t ROOM_AGE = timer_t'(DRAIN_MAX);

  logic   [ACTIVE_LIMIT_W:0] room_count;
  timer_t                    room_first;
  timer_t                    room_second;

  always_comb begin
    room_count = (ACTIVE_LIMIT_W + 1)'(u_sched.active_limit - u_sched.active_count);
    room_first = '0;
    room_second = '0;
    for (int x = 0; x < WARPS; x++) begin
      if (demote_on[x]) begin
        room_count = room_count + 1'b1;
        if (demote_age[x] > room_first) begin
          room_second = room_first;
          room_first = demote_age[x];
        end else if (demote_age[x] > room_second) begin
          room_second = demote_age[x];
        end
      end
    end
    if (u_sched.active_limit - u_sched.active_count >= 2) begin
      room_first = ROOM_AGE;
      room_second = ROOM_AGE;
    end else if (u_sched.active_limit != u_sched.active_count) begin
      room_second = room_first;
      room_first = ROOM_AGE;
    end
  end

  // A warp that waits to be promoted goes through these states. While a warp
  // ahead of it in ready order is still pending it waits at most about T
  // cycles before the two forced demotions that make room for both are under
  // way. Once it is the oldest it waits at most T cycles after the last
  // promotion for its own demotion, and then for the longest drain.
  localparam int unsigned AHEAD_WAIT = STARVE_CYCLES + 16;
  localparam int unsigned OLDEST_WAIT = AHEAD_WAIT + 2;
  localparam int unsigned COVERED_WAIT = STARVE_CYCLES + OLDEST_WAIT + 4;

  logic [WARPS-1:0] waiting_turn;

  for (genvar w = 0; w < WARPS; w++) begin : g_promote
    timer_t pending_cycles;
    timer_t ahead;
    timer_t ready_wait;
    timer_t since_promote;

    assign pending_cycles = g_bound[w].pending_cycles;
    assign ready_wait = timer_t'(u_sched.ready_wait[w]);
    assign since_promote = timer_t'(u_sched.since_promote);
    assign waiting_turn[w] = u_sched.promotable[w] && !u_sched.halting && pending_cycles != '0;

    always_comb begin
      ahead = '0;
      for (int x = 0; x < WARPS; x++) begin
        ahead += timer_t'(x != w && u_sched.promote_request[x] && u_sched.ready_older[w][x]);
      end
    end

    promote_within_bound: assert property (@(posedge clk) disable iff (!rst_n)
      pending_cycles <= promote_bound);

    // Counters against the readiness of the warp
    waiting_was_ready: assert property (@(posedge clk) disable iff (!rst_n)
      (pending_cycles == '0 && ready_wait == '0) || u_sched.promotable_q[w]);

    waiting_within_ready: assert property (@(posedge clk) disable iff (!rst_n)
      ready_wait <= timer_t'(STARVE_CYCLES)
      && (ready_wait == timer_t'(STARVE_CYCLES) || pending_cycles <= ready_wait));

    resident_since_promote: assert property (@(posedge clk) disable iff (!rst_n)
      since_promote <= timer_t'(STARVE_CYCLES) && 32'(u_sched.resident[w]) <= STARVE_CYCLES
      && (u_sched.pool[w] != ACTIVE || timer_t'(u_sched.resident[w]) >= since_promote));

    // A warp older in ready order has been ready at least as long
    for (genvar x = 0; x < WARPS; x++) begin : g_older
      if (x != w) begin : g_other
        older_ready_longer: assert property (@(posedge clk) disable iff (!rst_n)
          !(u_sched.promote_request[x] && u_sched.promote_request[w] && u_sched.ready_older[w][x])
          || u_sched.ready_wait[x] >= u_sched.ready_wait[w]);
      end
    end

    // With two warps ahead the pool has room, so they leave in the first
    // cycles of the wait, and no promotion happens while a warp is ahead
    wait_two_ahead: assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_turn[w] || ahead < 2 || pending_cycles <= 12'd2);

    wait_ahead_stalls: assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_turn[w] || ahead == '0 || pending_cycles < 12'd3
      || since_promote >= timer_t'(STARVE_CYCLES) || 32'(since_promote) + 3 >= 32'(pending_cycles));

    wait_ahead_uncovered: assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_turn[w] || ahead == '0 || room_count >= 2 || pending_cycles <= timer_t'(AHEAD_WAIT));

    wait_ahead_covered: assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_turn[w] || ahead == '0 || room_count < 2
      || 32'(pending_cycles) <= AHEAD_WAIT + 1 + 32'(room_second));

    wait_oldest_uncovered: assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_turn[w] || ahead != '0 || room_count != '0
      || 32'(pending_cycles) <= 32'(since_promote) + OLDEST_WAIT);

    wait_oldest_covered: assert property (@(posedge clk) disable iff (!rst_n)
      !waiting_turn[w] || ahead != '0 || room_count == '0
      || 32'(pending_cycles) <= COVERED_WAIT + 32'(room_first));
  end
`endif

endmodule
