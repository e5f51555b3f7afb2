// Unit testbench of the warp scheduler against a behavioural scoreboard
module tb_sched;
  import aby_pkg::*;

  localparam int unsigned DONE_PORTS = 4;
  localparam int unsigned WARPS_PER_CTA = WARPS / CTAS;
  localparam int unsigned USED_REGS = 12;
  localparam int unsigned BAR_INDEX = 30;
  localparam int unsigned PHASE_TIMEOUT = 150000;
  localparam int unsigned SPIN_WARPS = aby_cfg_pkg::ACTIVE_DEFAULT + 1;
  localparam int unsigned SPIN_RELEASE = 20;
  localparam int unsigned BEHIND_LIMIT = 2;
  localparam int unsigned MEM_BOUND_LIMIT = COLLECTORS - 1;
  localparam int unsigned RESET_COUNT = 8;

  typedef enum logic [2:0] {
    T_FREE,
    T_RUN,
    T_ENDED,
    T_KILLED
  } twarp_e;

  typedef enum logic [1:0] {
    CTRL_NONE,
    CTRL_BRANCH,
    CTRL_BAR,
    CTRL_EXIT
  } ctrl_e;

  // One instruction between its pick and its completion
  typedef struct {
    int    tag;
    int    warp;
    int    unit;
    reg_t  rd;
    bit    rd_en;
    ctrl_e ctrl;
    bit    mem;
    bit    fence;
    bit    csr;
    bit    load;
    bit    global_access;
    bit    long_kind;
    bit    handed;
    bit    checked;
    bit    marked;
    int    check_at;
    int    mark_at;
    int    ready_at;
  } inst_t;

  typedef struct {
    int when;
    int warp;
  } event_t;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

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

  aby_sched dut (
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

  // Loop bounds kept in variables so that the simulator does not unroll them
  int                     n_warps = WARPS;
  int                     n_ctas = CTAS;
  int                     n_slots = RFC_SLOTS;

  // Testbench state
  int                     now;
  int                     errors;
  int unsigned            seed;
  twarp_e                 tstate              [    WARPS];
  int                     cta_of_warp         [    WARPS];
  int                     fetch_index         [    WARPS];
  int                     issue_index         [    WARPS];
  int                     stream_len          [    WARPS];
  logic                   head_present        [    WARPS];
  int                     head_delay          [    WARPS];
  ctrl_e                  head_ctrl           [    WARPS];
  logic                   spinning            [    WARPS];
  logic                   chained             [    WARPS];
  logic                   free_running        [    WARPS];
  logic                   mixed               [    WARPS];
  logic                   mem_heavy           [    WARPS];
  logic                   fp_only             [    WARPS];
  logic                   slow_once           [    WARPS];
  int                     idle_demoting       [    WARPS];
  logic        [REGS-1:0] busy                [    WARPS];
  logic                   ctrl_wait           [    WARPS];
  logic                   check_wait          [    WARPS];
  logic                   stopped             [    WARPS];
  int                     behind              [    WARPS];
  int                     fence_open          [    WARPS];
  int                     csr_open            [    WARPS];
  int                     wq_hold             [    WARPS];
  int                     warp_slot           [    WARPS];
  int                     slot_owner          [RFC_SLOTS];
  logic                   slot_flushing       [RFC_SLOTS];
  int                     issued_total        [    WARPS];
  inst_t                  outstanding         [        $];
  event_t                 resolve_queue       [        $];
  event_t                 exit_queue          [        $];
  event_t                 flush_queue         [        $];
  int                     flush_queue_slot    [        $];
  int                     bar_arrived         [     CTAS];
  int                     bar_live            [     CTAS];
  logic                   bar_waiting         [    WARPS];
  int                     launch_queue        [        $];
  int                     launch_queue_cta    [        $];
  int                     kill_request;
  int                     fault_kills         [        $];
  int                     kill_driven;
  logic                   illegal_on;
  int                     illegal_warp;
  int                     ctas_left;
  int                     cta_warps;
  int                     limit;
  logic                   halt_on;
  logic                   halt_seen;
  int                     spin_count;
  int                     ready_percent;
  int                     bar_period;
  int                     since_demand;
  int                     barrier_stall;
  int                     serial_quiet        [    WARPS];
  int                     stat_idle_checks;

  // Statistics
  int                     stat_issued;
  int                     stat_demotions;
  int                     stat_promotions;
  int                     stat_promote_events;
  int                     stat_flushes;
  int                     stat_kills;
  int                     stat_faults;
  int                     stat_check_faults;
  int                     stat_behind;
  int                     stat_mem_full;
  int                     stat_check_cycle_picks;
  int                     stat_fp_only;
  logic                   slow_checks;
  int                     stat_halts;
  logic                   withdraw_mode;
  int                     withdraw_round;
  int                     withdraw_gap;
  int                     withdraw_from;
  int                     stat_withdraw_drain;
  int                     stat_withdraw_flush;
  int                     stat_dual;
  int                     stat_ends;
  int                     stat_bar_demotions;

  int                     trace_warp;

  function automatic void trace(int w, string text);
    if (w == trace_warp) $display("TRACE %0d w%0d: %s", now, w, text);
  endfunction

  function automatic void fail(string text);
    $display("ERROR %0d: %s", now, text);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic int outstanding_of(int w);
    int n;
    n = 0;
    foreach (outstanding[i]) if (outstanding[i].warp == w) n++;
    return n;
  endfunction

  // Work that can still read or write the warp's RFC slot
  // Memory-bound work in flight: memory instructions not yet checked and the
  // instructions picked behind an unchecked one
  function automatic int mem_bound_count();
    int n;
    n = 0;
    foreach (outstanding[i]) if (outstanding[i].mem && !outstanding[i].checked) n++;
    for (int w = 0; w < n_warps; w++) n += behind[w];
    return n;
  endfunction

  // A memory instruction, or any instruction behind an unchecked one, is held
  // back when it would take the count past the limit. The FP lane of the
  // large build leaves one place for a pick of lane 0.
  function automatic logic mem_held(int w, int s);
    return (head_uop[w].unit == UNIT_LSU || check_wait[w])
        && mem_bound_count() + s + 1 > int'(MEM_BOUND_LIMIT);
  endfunction

  function automatic int short_of(int w);
    int n;
    n = 0;
    foreach (outstanding[i]) begin
      if (outstanding[i].warp == w && !(outstanding[i].unit == UNIT_LSU
                                        && outstanding[i].checked
                                        && outstanding[i].long_kind)) begin
        n++;
      end
    end
    return n;
  endfunction

  function automatic logic [REGS-1:0] reg_bit(reg_t register, logic enable);
    return (REGS)'(enable) << register;
  endfunction

  function automatic logic [REGS-1:0] uses_of(uop_t uop);
    return reg_bit(uop.rs1, uop.rs1_en || (uop.dead && uop.dead_en[0])) |
        reg_bit(uop.rs2, uop.rs2_en || (uop.dead && uop.dead_en[1])) |
        reg_bit(uop.rs3, uop.rs3_en || (uop.dead && uop.dead_en[2])) | reg_bit(uop.rd, uop.rd_en);
  endfunction

  // Integer, FP and divide work may issue behind an unchecked access
  function automatic logic behind_ok(uop_t uop);
    return uop.unit != UNIT_LSU && !uop.is_ctrl && !uop.is_csr;
  endfunction

  function automatic reg_t random_reg();
    return reg_t'($urandom_range(1, USED_REGS));
  endfunction

  // Instruction stream of a warp; the tag is kept in the immediate
  function automatic uop_t make_uop(int w, int index, output ctrl_e ctrl);
    uop_t        uop;
    int unsigned kind;
    uop = '0;
    ctrl = CTRL_NONE;
    uop.pc = 32'h1000 + 32'(index) * 4;
    uop.imm = (32'(w) << 20) | 32'(index);
    uop.unit = UNIT_ALU;
    uop.op = 6'(ALU_ADD);
    uop.rs1 = random_reg();
    uop.rs2 = random_reg();
    uop.rs3 = random_reg();
    uop.rd = random_reg();
    uop.rs1_en = $urandom_range(0, 3) != 0;
    uop.rs2_en = $urandom_range(0, 1) != 0;

    if (!spinning[w] && index == stream_len[w]) begin
      uop.op = 6'(ALU_EXIT);
      uop.is_ctrl = 1'b1;
      uop.rs1_en = 1'b0;
      uop.rs2_en = 1'b0;
      ctrl = CTRL_EXIT;
      return uop;
    end
    if (!spinning[w] && (index == BAR_INDEX || (bar_period > 0 && index % bar_period == 0))) begin
      uop.op = 6'(ALU_BAR);
      uop.is_ctrl = 1'b1;
      uop.rs1_en = 1'b0;
      uop.rs2_en = 1'b0;
      ctrl = CTRL_BAR;
      return uop;
    end
    if (spinning[w] && mixed[w]) begin
      // A global load into x3, a shared load into x4, then a use of x3
      uop.rs2_en = 1'b0;
      uop.rd_en  = 1'b1;
      if (index % 3 == 0) begin
        uop.unit = UNIT_LSU;
        uop.op = 6'(LSU_LW);
        uop.is_mem = 1'b1;
        uop.rs1_en = 1'b0;
        uop.rd = reg_t'(3);
      end else if (index % 3 == 1) begin
        uop.unit = UNIT_LSU;
        uop.op = 6'(LSU_LW);
        uop.is_mem = 1'b1;
        uop.rs1_en = 1'b0;
        uop.rd = reg_t'(4);
      end else begin
        uop.rs1 = reg_t'(3);
        uop.rs1_en = 1'b1;
        uop.rd = reg_t'(5);
      end
      return uop;
    end
    if (spinning[w] && mem_heavy[w]) begin
      // A load followed by two FMAs, none depending on another
      uop.rs1_en = 1'b0;
      uop.rs2_en = 1'b0;
      uop.rd_en  = 1'b1;
      uop.rd     = reg_t'(2 + index % 10);
      if (index % 3 == 0) begin
        uop.unit = UNIT_LSU;
        uop.op = 6'(LSU_LW);
        uop.is_mem = 1'b1;
      end else begin
        uop.unit = UNIT_FPU;
        uop.op = 6'(FPU_FMADD);
      end
      return uop;
    end
    if (spinning[w] && fp_only[w]) begin
      uop.unit = UNIT_FPU;
      uop.op = 6'(FPU_FMADD);
      uop.rd = reg_t'(2 + index % 10);
      uop.rs1_en = 1'b0;
      uop.rs2_en = 1'b0;
      uop.rd_en = 1'b1;
      return uop;
    end
    if (spinning[w] && chained[w]) begin
      // Dependent chain: every instruction reads and writes x1
      uop.rs1 = reg_t'(1);
      uop.rd = reg_t'(1);
      uop.rs1_en = 1'b1;
      uop.rs2_en = 1'b0;
      uop.rd_en = 1'b1;
      return uop;
    end
    if (spinning[w] && free_running[w]) begin
      // Independent instructions, always ready
      uop.rd = reg_t'(2 + index % 10);
      uop.rs1_en = 1'b0;
      uop.rs2_en = 1'b0;
      uop.rd_en = 1'b1;
      return uop;
    end
    if (spinning[w]) begin
      // Shared-memory spin loop: short loads and compares only
      if (index % 2 == 0) begin
        uop.unit = UNIT_LSU;
        uop.op = 6'(LSU_LW);
        uop.is_mem = 1'b1;
        uop.rd_en = 1'b1;
      end else begin
        uop.rd_en = 1'b1;
      end
      return uop;
    end
    if (illegal_on && $urandom_range(0, 1999) == 0) begin
      uop.illegal = 1'b1;
      return uop;
    end

    kind = $urandom_range(0, 99);
    if (kind < 30) begin
      uop.rd_en = 1'b1;
    end else if (kind < 35) begin
      uop.op = 6'(ALU_BNE);
      uop.is_ctrl = 1'b1;
      ctrl = CTRL_BRANCH;
    end else if (kind < 38) begin
      uop.op = 6'(ALU_NOP);
      uop.dead = 1'b1;
      uop.rs1_en = 1'b0;
      uop.rs2_en = 1'b0;
      uop.dead_en = 3'($urandom_range(1, 7));
    end else if (kind < 58) begin
      uop.unit = UNIT_FPU;
      uop.op = 6'(FPU_FMADD);
      uop.rs3_en = $urandom_range(0, 1) != 0;
      uop.rd_en = 1'b1;
      if ($urandom_range(0, 19) == 0) begin
        uop.op = 6'(FPU_CSRRS);
        uop.is_csr = 1'b1;
        uop.rs2_en = 1'b0;
      end
    end else if (kind < 63) begin
      uop.unit = UNIT_DIV;
      uop.op = 6'(DIV_DIV);
      uop.rd_en = 1'b1;
    end else if (kind < 82) begin
      uop.unit = UNIT_LSU;
      uop.op = 6'(LSU_LW);
      uop.is_mem = 1'b1;
      uop.rd_en = 1'b1;
      uop.rs2_en = 1'b0;
    end else if (kind < 95) begin
      uop.unit = UNIT_LSU;
      uop.op = 6'(LSU_SW);
      uop.is_mem = 1'b1;
      uop.rs1_en = 1'b1;
      uop.rs2_en = 1'b1;
    end else if (kind < 97) begin
      uop.unit = UNIT_LSU;
      uop.op = 6'(LSU_FENCE);
      uop.is_mem = 1'b1;
      uop.rs1_en = 1'b0;
      uop.rs2_en = 1'b0;
    end else begin
      uop.rd_en = 1'b1;
    end
    return uop;
  endfunction

  // Head presented by the instruction buffer model
  uop_t head_uop[WARPS];

  task automatic drive_heads();
    ctrl_e ctrl;
    for (int w = 0; w < n_warps; w++) begin
      // Fetch moves the head in the cycle after the pop, which comes a cycle
      // after the pick, so the picked head stays in view for one more cycle
      if (popped_stale[w]) begin
        ibuf.head_valid[w] = 1'b1;
        ibuf.head[w] = stale_uop[w];
        popped_stale[w] = 1'b0;
        continue;
      end
      if (!head_present[w] && tstate[w] == T_RUN && ibuf.active[w]
          && (spinning[w] || fetch_index[w] <= stream_len[w])) begin
        if (head_delay[w] > 0) begin
          head_delay[w]--;
        end else begin
          head_uop[w] = make_uop(w, fetch_index[w], ctrl);
          head_ctrl[w] = ctrl;
          head_present[w] = 1'b1;
        end
      end
      ibuf.head_valid[w] = head_present[w];
      ibuf.head[w] = head_uop[w];
    end
  endtask

  // Start a CTA of n warps in free warp slots
  function automatic void queue_cta(int c, int n);
    int placed;
    placed = 0;
    for (int w = 0; w < n_warps && placed < n; w++) begin
      if (tstate[w] == T_FREE) begin
        logic queued;
        queued = 1'b0;
        foreach (launch_queue[i]) if (launch_queue[i] == w) queued = 1'b1;
        if (!queued) begin
          launch_queue.push_back(w);
          launch_queue_cta.push_back(c);
          placed++;
        end
      end
    end
  endfunction

  function automatic void start_warp(int w, int c);
    trace(w, $sformatf("launch cta %0d", c));
    tstate[w] = T_RUN;
    cta_of_warp[w] = c;
    fetch_index[w] = 0;
    issue_index[w] = 0;
    stream_len[w] = $urandom_range(BAR_INDEX + 10, BAR_INDEX + 120);
    head_present[w] = 1'b0;
    head_delay[w] = 0;
    busy[w] = '0;
    ctrl_wait[w] = 1'b0;
    check_wait[w] = 1'b0;
    stopped[w] = 1'b0;
    behind[w] = 0;
    fence_open[w] = 0;
    csr_open[w] = 0;
    bar_waiting[w] = 1'b0;
    bar_live[c]++;
  endfunction

  // Barrier model of the SIMT side
  function automatic void bar_release_check(int c);
    if (bar_arrived[c] != 0 && bar_arrived[c] == bar_live[c]) begin
      for (int v = 0; v < n_warps; v++) begin
        if (bar_waiting[v] && cta_of_warp[v] == c) begin
          bar_waiting[v] = 1'b0;
          resolve_queue.push_back('{now + 1, v});
        end
      end
      bar_arrived[c] = 0;
    end
  endfunction

  // Picked heads still in view, and the picks that the pops must repeat
  logic [WARPS-1:0] popped_stale;
  uop_t             stale_uop         [WARPS];
  logic             last_pick_valid   [ISSUE_W];
  int               last_pick_warp    [ISSUE_W];

  // Inputs for the next cycle
  int done_index[DONE_PORTS];
  int check_index;
  int mark_index;
  int flush_done_index;

  // The long report of a load-store completion comes in the cycle of the
  // completion or in the next one, at random. The next cycle's report is
  // driven first, so that two reports never meet.
  bit    long_due;
  warp_t long_due_warp;

  task automatic drive_inputs();
    drive_heads();

    // Completions, one per unit port
    done.valid = '0;
    lsu.done_long = long_due;
    lsu.done_long_warp = long_due_warp;
    long_due = 1'b0;
    for (int p = 0; p < DONE_PORTS; p++) begin
      done_index[p] = -1;
      foreach (outstanding[i]) begin
        inst_t it;
        logic  older_lsu;
        it = outstanding[i];
        if (it.unit != p || !it.handed || it.ready_at > now) continue;
        if (it.mem && !it.checked) continue;
        if (it.fence) begin
          older_lsu = 1'b0;
          for (int j = 0; j < i; j++) begin
            if (outstanding[j].warp == it.warp && outstanding[j].unit == UNIT_LSU) begin
              older_lsu = 1'b1;
            end
          end
          if (older_lsu) continue;
        end
        done_index[p] = i;
        break;
      end
      if (done_index[p] >= 0) begin
        done.valid[p] = 1'b1;
        done.warp[p] = warp_t'(outstanding[done_index[p]].warp);
        done.rd[p] = outstanding[done_index[p]].rd;
        done.rd_en[p] = outstanding[done_index[p]].rd_en;
        if (p == UNIT_LSU && outstanding[done_index[p]].long_kind) begin
          if (!lsu.done_long && $urandom_range(0, 1) == 0) begin
            lsu.done_long = 1'b1;
            lsu.done_long_warp = done.warp[p];
          end else begin
            long_due = 1'b1;
            long_due_warp = done.warp[p];
          end
        end
      end
    end

    // Address checks and long-latency marks
    lsu.check_valid = 1'b0;
    lsu.mark_valid = 1'b0;
    check_index = -1;
    mark_index = -1;
    foreach (outstanding[i]) begin
      if (check_index < 0 && outstanding[i].mem
          && outstanding[i].handed && !outstanding[i].checked
          && outstanding[i].check_at <= now) begin
        check_index = i;
      end
      if (mark_index < 0 && outstanding[i].checked && outstanding[i].global_access
          && outstanding[i].load && !outstanding[i].marked && outstanding[i].mark_at <= now
          && !(done_index[UNIT_LSU] == i)) begin
        mark_index = i;
      end
    end
    if (check_index >= 0) begin
      lsu.check_valid = 1'b1;
      lsu.check_warp  = warp_t'(outstanding[check_index].warp);
      lsu.check_long  = outstanding[check_index].global_access || !outstanding[check_index].load;
      lsu.check_fault = 1'b0;
      if (illegal_on && tstate[outstanding[check_index].warp] == T_RUN
          && !outstanding[check_index].fence && $urandom_range(0, 149) == 0) begin
        lsu.check_fault = 1'b1;
        lsu.check_long  = 1'b1;
      end
    end
    if (mark_index >= 0) begin
      lsu.mark_valid = 1'b1;
      lsu.mark_warp = warp_t'(outstanding[mark_index].warp);
      lsu.mark_rd = outstanding[mark_index].rd;
    end

    // SIMT side
    simt.resolve_valid = 1'b0;
    if (resolve_queue.size() != 0 && resolve_queue[0].when <= now) begin
      simt.resolve_valid = 1'b1;
      simt.resolve_warp  = warp_t'(resolve_queue[0].warp);
    end
    simt.exit_valid = 1'b0;
    if (exit_queue.size() != 0 && exit_queue[0].when <= now) begin
      simt.exit_valid = 1'b1;
      simt.exit_warp  = warp_t'(exit_queue[0].warp);
    end
    for (int w = 0; w < n_warps; w++) begin
      simt.bar_wait[w] = bar_waiting[w];
    end

    // Register path
    for (int s = 0; s < ISSUE_W; s++) begin
      issue.ready[s] = $urandom_range(0, 99) < ready_percent;
    end
    slot.flush_ready = $urandom_range(0, 3) != 0;
    slot.flush_done  = 1'b0;
    flush_done_index = -1;
    if (flush_queue.size() != 0 && flush_queue[0].when <= now) begin
      slot.flush_done = 1'b1;
      slot.flush_done_slot = rfc_slot_t'(flush_queue_slot[0]);
      flush_done_index = 0;
    end
    for (int w = 0; w < n_warps; w++) begin
      wq.busy[w] = wq_hold[w] > 0;
      ctx.warp_killed[w] = tstate[w] == T_KILLED;
    end

    // Control
    launch.valid = 1'b0;
    if (launch_queue.size() != 0) begin
      int w;
      w = launch_queue[0];
      launch.valid = 1'b1;
      launch.warp = warp_t'(w);
      launch.cta = cta_t'(launch_queue_cta[0]);
      launch.pc = 32'h1000;
      launch.mask = '1;
      ctx.warp_cta[w] = cta_t'(launch_queue_cta[0]);
    end
    ctx.kill_valid = 1'b0;
    kill_driven = kill_request;
    if (kill_request >= 0) begin
      ctx.kill_valid = 1'b1;
      ctx.kill_cta   = cta_t'(kill_request);
    end
    ctx.halt_req = halt_on;
  endtask

  // Effects of the cycle, sampled before the clock edge
  task automatic sample ();
    int active_count;
    int picked_warp  [ISSUE_W];

    if (trace_warp >= 0) begin
      trace(trace_warp, $sformatf(
            "pool %0d inflight %0d long %0d check %0d discard %0d out %b ready %b warp %0d pick %b",
            dut.pool[trace_warp],
            dut.inflight[trace_warp],
            dut.long_inflight[trace_warp],
            dut.check_pending[trace_warp],
            slot.discard[trace_warp],
            issue.valid,
            issue.ready,
            issue.inst[0].warp,
            ibuf.pop_valid
            ));
    end

    // The RFC drops the results of a stopped warp from the cycle after its fault
    for (int w = 0; w < n_warps; w++) begin
      if (stopped[w] && !slot.discard[w]) fail($sformatf("warp %0d stopped but not discarded", w));
    end

    // An issue slot that can take an instruction stays idle only when no warp
    // is ready for it. A warp whose head has just arrived, or whose control
    // instruction resolved in the previous cycle, counts as ready. The CSR and
    // FENCE blocks are left two cycles to clear, because the scheduler clears
    // them from its own registered counts.
    for (int w = 0; w < n_warps; w++) begin
      if (csr_open[w] != 0 || fence_open[w] != 0) serial_quiet[w] = 0;
      else if (serial_quiet[w] < 3) serial_quiet[w]++;
    end
    for (int s = 0; s < ISSUE_W; s++) begin
      if (!dut.pick_valid[s] && (!issue.valid[s] || issue.ready[s]) && !halt_on && !dut.halting)
      begin
        for (int w = 0; w < n_warps; w++) begin
          logic held;
          held = 1'b0;
          for (int other = 0; other < ISSUE_W; other++) begin
            if (other != s && issue.valid[other] && int'(issue.inst[other].warp) == w) held = 1'b1;
          end
          if (tstate[w] == T_RUN && ibuf.active[w] && !dut.demoting[w] && !dut.flush_busy[w]
              && head_present[w]
              && !head_uop[w].illegal && (uses_of(
                  head_uop[w]
              ) & busy[w]) == '0 && !ctrl_wait[w]
              && (!check_wait[w] || (behind_ok(head_uop[w]) && behind[w] < BEHIND_LIMIT))
              && !mem_held(w, s) && !stopped[w] && serial_quiet[w] >= 3 &&
                  !ctx.warp_killed[w] && !held && !(head_uop[w].is_csr && outstanding_of(
                  w
              ) != 0) && (ISSUE_W == 1 || (head_uop[w].unit == UNIT_FPU) == (s == 1))) begin
            fail($sformatf("slot %0d idle while warp %0d is ready", s, w));
          end
        end
        stat_idle_checks++;
      end
    end

    // Pops repeat the last cycle's picks
    for (int s = 0; s < ISSUE_W; s++) begin
      if (ibuf.pop_valid[s] != last_pick_valid[s]
          || (last_pick_valid[s] && int'(ibuf.pop_warp[s]) != last_pick_warp[s])) begin
        fail($sformatf("slot %0d pop %0d of warp %0d, the last cycle picked %0d of warp %0d", s,
                       ibuf.pop_valid[s], ibuf.pop_warp[s], last_pick_valid[s],
                       last_pick_warp[s]));
      end
      last_pick_valid[s] = dut.pick_valid[s];
      last_pick_warp[s]  = int'(dut.pick_warp[s]);
    end

    // Picks
    for (int s = 0; s < ISSUE_W; s++) begin
      picked_warp[s] = -1;
      if (dut.pick_valid[s]) begin
        int    w;
        uop_t  uop;
        inst_t it;
        w = int'(dut.pick_warp[s]);
        picked_warp[s] = w;
        uop = head_uop[w];
        if (!head_present[w]) fail($sformatf("warp %0d picked without a head", w));
        if (!ibuf.active[w]) fail($sformatf("warp %0d issued while not active", w));
        if (tstate[w] != T_RUN) fail($sformatf("warp %0d issued after exit or kill", w));
        if ((uses_of(uop) & busy[w]) != '0) begin
          fail($sformatf("warp %0d issued %h with a busy register", w, uop.imm));
        end
        if (ctrl_wait[w]) fail($sformatf("warp %0d issued past an unresolved branch", w));
        if (check_wait[w] && !behind_ok(uop)) begin
          fail($sformatf("warp %0d issued a unit %0d instruction past an unchecked access", w,
                         uop.unit));
        end
        if (check_wait[w] && check_index >= 0 && int'(lsu.check_warp) == w) begin
          stat_check_cycle_picks++;
        end
        if (check_wait[w]) begin
          stat_behind++;
          behind[w]++;
          if (behind[w] > BEHIND_LIMIT) begin
            fail($sformatf("warp %0d issued %0d instructions past an unchecked access", w,
                           behind[w]));
          end
        end
        if (stopped[w] || slot.discard[w]) begin
          fail($sformatf("warp %0d issued after its fault", w));
        end
        if (fence_open[w] != 0) fail($sformatf("warp %0d issued past an open fence", w));
        if (csr_open[w] != 0) fail($sformatf("warp %0d issued past a CSR access", w));
        if (uop.is_csr && outstanding_of(w) != 0) begin
          fail($sformatf("warp %0d issued a CSR access with work in flight", w));
        end
        if (uop.illegal) fail($sformatf("warp %0d issued an illegal instruction", w));
        if (halt_on && halt_seen) fail("issue while halted");
        if (warp_slot[w] >= 0 && (slot_flushing[warp_slot[w]]
                                  || (slot.flush_valid && int'(slot.flush_slot) == warp_slot[w])))
        begin
          fail($sformatf("warp %0d issued while slot %0d is flushed", w, warp_slot[w]));
        end
        if (ISSUE_W > 1 && (uop.unit == UNIT_FPU) != (s == 1)) begin
          fail($sformatf("slot %0d took a unit %0d instruction", s, uop.unit));
        end
        it = '{
            tag: int'(uop.imm),
            warp: w,
            unit: int'(uop.unit),
            rd: uop.rd,
            rd_en: uop.rd_en,
            ctrl: head_ctrl[w],
            mem: uop.is_mem,
            fence: uop.unit == UNIT_LSU && uop.op == 6'(LSU_FENCE),
            csr: uop.is_csr,
            load: uop.unit == UNIT_LSU && uop.rd_en,
            global_access: 1'b0,
            long_kind: 1'b0,
            handed: 1'b0,
            checked: 1'b0,
            marked: 1'b0,
            check_at: 0,
            mark_at: 0,
            ready_at: 0
        };
        outstanding.push_back(it);
        trace(w, $sformatf(
              "pick %h unit %0d rd %0d/%0d ctrl %0d mem %0d",
              it.tag,
              it.unit,
              it.rd,
              it.rd_en,
              it.ctrl,
              it.mem
              ));
        busy[w] |= reg_bit(uop.rd, uop.rd_en);
        if (uop.is_ctrl) ctrl_wait[w] = 1'b1;
        if (it.mem && !it.fence) check_wait[w] = 1'b1;
        if (it.fence) fence_open[w]++;
        if (it.csr) csr_open[w]++;
        head_present[w] = 1'b0;
        popped_stale[w] = 1'b1;
        stale_uop[w]    = uop;
        head_delay[w]   = $urandom_range(0, 2);
        fetch_index[w]++;
        issued_total[w]++;
        stat_issued++;
        if (spinning[w] && w == SPIN_WARPS - 1) spin_count++;
      end
    end
    // The picks of this cycle, before its check, stay within the limit
    begin
      int mem_bound;
      mem_bound = mem_bound_count();
      if (mem_bound > int'(MEM_BOUND_LIMIT)) begin
        fail($sformatf("%0d memory-bound instructions in flight, limit %0d", mem_bound,
                       MEM_BOUND_LIMIT));
      end
      if (mem_bound == int'(MEM_BOUND_LIMIT)) stat_mem_full++;
    end
    for (int s = 0; s < ISSUE_W; s++) begin
      if (picked_warp[s] >= 0 && fp_only[picked_warp[s]]) stat_fp_only++;
    end

    if (ISSUE_W > 1 && picked_warp[0] >= 0 && picked_warp[ISSUE_W-1] >= 0) begin
      stat_dual++;
      if (picked_warp[0] == picked_warp[ISSUE_W-1]) fail("both slots took one warp");
    end

    // Hand-over to the register path, in order per warp
    for (int s = 0; s < ISSUE_W; s++) begin
      if (issue.valid[s] && issue.ready[s]) begin
        issue_t inst;
        int     w;
        int     tag;
        inst = issue.inst[s];
        w = int'(inst.warp);
        tag = int'(inst.uop.imm);
        if (tag != ((w << 20) | issue_index[w])) begin
          fail($sformatf("warp %0d issued tag %h, expected index %0d", w, tag, issue_index[w]));
        end
        if (inst.seq != seq_t'(issue_index[w])) begin
          fail($sformatf("warp %0d sequence %0d, expected %0d", w, inst.seq, issue_index[w]));
        end
        if (inst.mask != simt.active_mask[w]) fail($sformatf("warp %0d mask differs", w));
        if (inst.has_slot != (warp_slot[w] >= 0)
            || (inst.has_slot && int'(inst.slot) != warp_slot[w])) begin
          fail($sformatf(
               "warp %0d issued with slot %0d/%0d, model %0d",
               w,
               inst.has_slot,
               inst.slot,
               warp_slot[w]
               ));
        end
        issue_index[w]++;
        trace(w, $sformatf("hand over %h slot %0d", tag, s));
        foreach (outstanding[i]) begin
          if (outstanding[i].tag == tag) begin
            outstanding[i].handed = 1'b1;
            outstanding[i].check_at = now + $urandom_range(2, 6);
            if (slow_checks && outstanding[i].mem) begin
              outstanding[i].check_at = now + $urandom_range(100, 300);
            end
            outstanding[i].global_access = $urandom_range(0, 1) == 0 && !spinning[w];
            if (mixed[w]) outstanding[i].global_access = outstanding[i].rd == reg_t'(3);
            outstanding[i].mark_at = outstanding[i].check_at + $urandom_range(1, 10);
            case (outstanding[i].unit)
              UNIT_ALU: outstanding[i].ready_at = now + $urandom_range(2, 4);
              UNIT_FPU: outstanding[i].ready_at = now + $urandom_range(4, 8);
              UNIT_DIV: outstanding[i].ready_at = now + $urandom_range(8, 40);
              default: begin
                if (outstanding[i].global_access) begin
                  outstanding[i].ready_at = now + $urandom_range(20, 300);
                end else begin
                  outstanding[i].ready_at = now + $urandom_range(4, 24);
                end
              end
            endcase
            if (mixed[w] && outstanding[i].global_access) begin
              outstanding[i].ready_at = now + 1500;
            end
            if (slow_once[w] && outstanding[i].unit == UNIT_LSU) begin
              outstanding[i].ready_at = now + 2500;
              slow_once[w] = 1'b0;
            end
            if (outstanding[i].ctrl == CTRL_BRANCH) begin
              resolve_queue.push_back('{now + $urandom_range(3, 8), w});
            end else if (outstanding[i].ctrl == CTRL_BAR) begin
              int c;
              c = cta_of_warp[w];
              bar_waiting[w] = 1'b1;
              bar_arrived[c]++;
              bar_release_check(c);
            end else if (outstanding[i].ctrl == CTRL_EXIT) begin
              exit_queue.push_back('{now + $urandom_range(3, 8), w});
            end
            break;
          end
        end
      end
    end

    // Completions driven this cycle, removed last so that picks saw them busy
    for (int p = DONE_PORTS - 1; p >= 0; p--) begin
      if (done_index[p] >= 0) begin
        inst_t it;
        it = outstanding[done_index[p]];
        trace(it.warp, $sformatf("done %h port %0d", it.tag, p));
        if (it.rd_en) busy[it.warp][it.rd] = 1'b0;
        if (it.fence) fence_open[it.warp]--;
        if (it.csr) csr_open[it.warp]--;
        if ($urandom_range(0, 3) == 0) wq_hold[it.warp] = $urandom_range(1, 6);
      end
    end
    begin
      int order[DONE_PORTS];
      int n;
      n = 0;
      for (int p = 0; p < DONE_PORTS; p++) if (done_index[p] >= 0) order[n++] = done_index[p];
      order.rsort();
      for (int i = 0; i < n; i++) outstanding.delete(order[i]);
    end

    // Checks and marks land after completions have been removed
    if (check_index >= 0) begin
      int w;
      w = int'(lsu.check_warp);
      foreach (outstanding[i]) begin
        if (outstanding[i].warp == w && outstanding[i].mem && !outstanding[i].checked) begin
          outstanding[i].checked   = 1'b1;
          outstanding[i].long_kind = lsu.check_long;
          break;
        end
      end
      check_wait[w] = 1'b0;
      behind[w] = 0;
      if (lsu.check_fault) begin
        stopped[w] = 1'b1;
        stat_check_faults++;
        fault_kills.push_back(cta_of_warp[w]);
      end
      trace(w, $sformatf("check long %0d fault %0d", lsu.check_long, lsu.check_fault));
    end
    if (mark_index >= 0) begin
      foreach (outstanding[i]) begin
        if (outstanding[i].warp == int'(lsu.mark_warp) && outstanding[i].load
            && outstanding[i].rd == lsu.mark_rd && outstanding[i].checked) begin
          outstanding[i].marked = 1'b1;
        end
      end
    end
    if (simt.resolve_valid) begin
      ctrl_wait[resolve_queue[0].warp] = 1'b0;
      void'(resolve_queue.pop_front());
    end
    if (simt.exit_valid) begin
      int w;
      w = exit_queue[0].warp;
      void'(exit_queue.pop_front());
      ctrl_wait[w] = 1'b0;
      if (tstate[w] == T_RUN) begin
        tstate[w] = T_ENDED;
        bar_live[cta_of_warp[w]]--;
        bar_release_check(cta_of_warp[w]);
      end
    end

    // Slots
    if (slot.assign_valid) begin
      int s;
      int w;
      s = int'(slot.assign_slot);
      w = int'(slot.assign_warp);
      if (slot_owner[s] >= 0) fail($sformatf("slot %0d assigned while owned", s));
      if (warp_slot[w] >= 0) fail($sformatf("warp %0d given a second slot", w));
      if (ctx.rfc_bypass) fail("slot assigned under bypass");
      slot_owner[s] = w;
      warp_slot[w]  = s;
      trace(w, $sformatf("assign slot %0d", s));
      stat_promotions++;
    end
    if (slot.flush_valid && slot.flush_ready) begin
      int s;
      int w;
      s = int'(slot.flush_slot);
      w = slot_owner[s];
      if (w < 0 || slot_flushing[s]) begin
        fail($sformatf("flush of slot %0d that is not held", s));
      end else begin
        if (short_of(w) != 0) begin
          fail($sformatf("slot of warp %0d flushed with %0d short results in flight", w, short_of(w)
               ));
        end
        if (tstate[w] == T_RUN && slot.flush_drop) begin
          fail($sformatf("warp %0d flush drop %0d in state %0d", w, slot.flush_drop, tstate[w]));
        end
        slot_flushing[s] = 1'b1;
        trace(w, $sformatf("flush slot %0d drop %0d", s, slot.flush_drop));
        flush_queue.push_back('{now + $urandom_range(1, 8), w});
        flush_queue_slot.push_back(s);
        stat_flushes++;
      end
    end
    if (flush_done_index >= 0) begin
      int s;
      s = flush_queue_slot[0];
      warp_slot[slot_owner[s]] = -1;
      slot_owner[s] = -1;
      slot_flushing[s] = 1'b0;
      void'(flush_queue.pop_front());
      void'(flush_queue_slot.pop_front());
    end

    // Pool size and demotion
    active_count = 0;
    for (int w = 0; w < n_warps; w++) begin
      if (ibuf.active[w]) active_count++;
      if (ibuf.active[w] == 1'b0 && warp_slot[w] >= 0 && !slot_flushing[warp_slot[w]]
          && tstate[w] == T_RUN && halt_seen == 1'b0) begin
        fail($sformatf("warp %0d left the active pool holding slot %0d", w, warp_slot[w]));
      end
    end
    if (active_count > limit)
      fail($sformatf("%0d active warps over limit %0d", active_count, limit));
    if (count.demotion) stat_demotions++;

    // A warp at a barrier is demoted only for a pending warp that could take
    // its place. The scheduler counts those a cycle late, so a demand seen up
    // to three cycles back is accepted.
    begin
      logic demand;
      demand = 1'b0;
      for (int w = 0; w < n_warps; w++) begin
        if (tstate[w] == T_RUN && !ibuf.active[w] && !bar_waiting[w] && fence_open[w] == 0) begin
          demand = 1'b1;
        end
      end
      since_demand = (demand && active_count >= limit) ? 0 : since_demand + 1;
    end
    // A pool full of barrier waiters must not hold out a pending warp that
    // waits on nothing, whether or not its buffer has an instruction
    begin
      logic held_out;
      logic all_waiting;
      held_out = 1'b0;
      all_waiting = active_count >= limit;
      for (int w = 0; w < n_warps; w++) begin
        logic long_wait;
        long_wait = 1'b0;
        foreach (outstanding[i]) begin
          if (outstanding[i].warp == w && outstanding[i].marked && outstanding[i].rd_en) begin
            long_wait = 1'b1;
          end
        end
        if (tstate[w] == T_RUN && !ibuf.active[w] && !bar_waiting[w] && fence_open[w] == 0
            && !long_wait) begin
          held_out = 1'b1;
        end
        if (ibuf.active[w] && (!bar_waiting[w] || dut.demoting[w])) all_waiting = 1'b0;
      end
      barrier_stall = (held_out && all_waiting && !halt_on) ? barrier_stall + 1 : 0;
      if (barrier_stall == 8) begin
        fail("the pool stays full of barrier waiters while a pending warp could run");
      end
    end
    if (dut.demote_valid && bar_waiting[dut.demote_warp] && fence_open[dut.demote_warp] == 0) begin
      stat_bar_demotions++;
      if (since_demand > 3) begin
        fail($sformatf(
             "warp %0d demoted at a barrier with no pending warp to take its place", dut.demote_warp
             ));
      end
    end
    if (dut.promote_valid) stat_promote_events++;

    // A demotion waits only for work that can still touch the RFC slot
    for (int w = 0; w < n_warps; w++) begin
      logic flushing;
      flushing = warp_slot[w] >= 0 && slot_flushing[warp_slot[w]];
      if (dut.demoting[w] && ibuf.active[w] && short_of(
              w
          ) == 0 && !flushing && !(slot.flush_valid && !slot.flush_ready)) begin
        idle_demoting[w]++;
        if (idle_demoting[w] == 2 * n_warps + 8) begin
          fail($sformatf("demoting warp %0d waits with no short-latency work in flight", w));
        end
      end else begin
        idle_demoting[w] = 0;
      end
    end

    // Warp end
    if (launch.done_valid) begin
      int w;
      w = int'(launch.done_warp);
      if (tstate[w] != T_ENDED && tstate[w] != T_KILLED) begin
        fail($sformatf("warp %0d ended in state %0d", w, tstate[w]));
      end
      if (outstanding_of(w) != 0) fail($sformatf("warp %0d ended with work in flight", w));
      if (wq_hold[w] > 0) fail($sformatf("warp %0d ended with queued writes", w));
      if (warp_slot[w] >= 0) fail($sformatf("warp %0d ended holding a slot", w));
      trace(w, "end");
      tstate[w] = T_FREE;
      head_present[w] = 1'b0;
      stat_ends++;
    end

    // Illegal instruction
    if (fault.valid) begin
      int w;
      w = int'(fault.warp);
      stat_faults++;
      if (fault.cause != FAULT_ILLEGAL || !head_present[w] || !head_uop[w].illegal
          || fault.pc != head_uop[w].pc) begin
        fail($sformatf("unexpected fault of warp %0d", w));
      end
      stopped[w] = 1'b1;
      if (tstate[w] == T_RUN) fault_kills.push_back(cta_of_warp[w]);
    end
    if (kill_request < 0 && fault_kills.size() != 0) kill_request = fault_kills.pop_front();


    // Halt
    if (dbg.halted && halt_on && !halt_seen) begin
      halt_seen = 1'b1;
      stat_halts++;
      if (outstanding.size() != 0) fail("halted with work in flight");
      for (int s = 0; s < n_slots; s++) begin
        if (slot_owner[s] >= 0) begin
          int w;
          w = slot_owner[s];
          if (tstate[w] == T_RUN) fail($sformatf("halted while warp %0d holds slot %0d", w, s));
        end
      end
      if (active_count != 0) fail("halted with active warps");
    end
  endtask

  // Housekeeping after the edge
  task automatic after_edge();
    if (kill_driven >= 0) begin
      for (int w = 0; w < n_warps; w++) begin
        if (cta_of_warp[w] == kill_driven && (tstate[w] == T_RUN || tstate[w] == T_ENDED)) begin
          if (tstate[w] == T_RUN) bar_live[kill_driven]--;
          tstate[w] = T_KILLED;
          trace(w, "killed");
          bar_waiting[w]  = 1'b0;
          head_present[w] = 1'b0;
        end
      end
      bar_arrived[kill_driven] = 0;
      resolve_queue = resolve_queue.find(e) with (tstate[e.warp] != T_KILLED);
      exit_queue = exit_queue.find(e) with (tstate[e.warp] != T_KILLED);
      stat_kills++;
      if (kill_request == kill_driven) kill_request = -1;
      kill_driven = -1;
    end
    if (launch.valid) begin
      start_warp(launch_queue[0], launch_queue_cta[0]);
      void'(launch_queue.pop_front());
      void'(launch_queue_cta.pop_front());
    end
    for (int w = 0; w < n_warps; w++) begin
      if (wq_hold[w] > 0) wq_hold[w]--;
    end
  endtask

  // One-edge resets. The stimulus arms one, rst_n is then low at exactly one
  // rising edge, and the model forgets all it held right after that edge.
  logic reset_armed;
  logic reset_pulsing;
  int   resets_left;
  int   reset_next;
  int   stat_resets;
  int   stat_reset_inflight;
  int   stat_reset_branches;
  int   stat_reset_flushes;

  task automatic reset_model();
    $display("reset at cycle %0d: %0d in flight, %0d slot flushes", now, outstanding.size(),
             flush_queue.size());

    // CTAs lost to the reset run again
    for (int c = 0; c < n_ctas; c++) begin
      logic used;
      used = 1'b0;
      for (int w = 0; w < n_warps; w++) begin
        if (tstate[w] != T_FREE && tstate[w] != T_ENDED && cta_of_warp[w] == c) used = 1'b1;
      end
      foreach (launch_queue_cta[i]) if (launch_queue_cta[i] == c) used = 1'b1;
      if (used) ctas_left++;
    end

    for (int w = 0; w < n_warps; w++) begin
      tstate[w] = T_FREE;
      cta_of_warp[w] = -1;
      head_present[w] = 1'b0;
      popped_stale[w] = 1'b0;
      head_delay[w] = 0;
      busy[w] = '0;
      ctrl_wait[w] = 1'b0;
      check_wait[w] = 1'b0;
      stopped[w] = 1'b0;
      behind[w] = 0;
      fence_open[w] = 0;
      csr_open[w] = 0;
      wq_hold[w] = 0;
      warp_slot[w] = -1;
      bar_waiting[w] = 1'b0;
      serial_quiet[w] = 3;
      idle_demoting[w] = 0;
    end
    for (int s = 0; s < ISSUE_W; s++) last_pick_valid[s] = 1'b0;
    for (int s = 0; s < n_slots; s++) begin
      slot_owner[s] = -1;
      slot_flushing[s] = 1'b0;
    end
    for (int c = 0; c < n_ctas; c++) begin
      bar_arrived[c] = 0;
      bar_live[c] = 0;
    end
    outstanding.delete();
    resolve_queue.delete();
    exit_queue.delete();
    flush_queue.delete();
    flush_queue_slot.delete();
    launch_queue.delete();
    launch_queue_cta.delete();
    fault_kills.delete();
    kill_request = -1;
    kill_driven = -1;
    long_due = 1'b0;
    halt_on = 1'b0;
    halt_seen = 1'b0;
    barrier_stall = 0;
    since_demand = 1000;

    // A CTA in the first cycle after the reset
    if (ctas_left > 0) begin
      queue_cta(0, cta_warps);
      ctas_left--;
    end
  endtask

  // Reset values, seen in the first cycle with rst_n high
  task automatic check_after_reset();
    for (int w = 0; w < n_warps; w++) begin
      if (dut.pool[w] != '0) fail($sformatf("warp %0d in pool %0d after reset", w, dut.pool[w]));
      if (dut.inflight[w] != '0) fail($sformatf("warp %0d counts work in flight after reset", w));
      if (ibuf.active[w]) fail($sformatf("warp %0d active after reset", w));
    end
    if (issue.valid != '0) fail("issue valid after reset");
    if (slot.flush_valid) fail("slot flush requested after reset");
    if (dut.mem_count + dut.mem_recent != 0) fail("memory-bound work counted after reset");
  endtask

  // Arm a reset while work is in flight. Every third waits for an unresolved
  // branch and every third for a slot flush, for a while at most.
  function automatic logic reset_moment();
    logic branch;
    logic flushing;
    if (outstanding.size() == 0) return 1'b0;
    if (now > reset_next + 2000) return 1'b1;
    branch = 1'b0;
    for (int w = 0; w < n_warps; w++) if (ctrl_wait[w]) branch = 1'b1;
    flushing = flush_queue.size() != 0;
    case (stat_resets % 3)
      1: return branch;
      2: return flushing;
      default: return 1'b1;
    endcase
  endfunction

  task automatic arm_reset();
    if (resets_left == 0 || now < reset_next || reset_armed || reset_pulsing || !reset_moment())
    begin
      return;
    end
    stat_resets++;
    stat_reset_inflight += outstanding.size();
    for (int w = 0; w < n_warps; w++) stat_reset_branches += ctrl_wait[w] ? 1 : 0;
    stat_reset_flushes += flush_queue.size();
    reset_armed = 1'b1;
    resets_left--;
    reset_next = now + $urandom_range(20, 900);
  endtask

  // One process runs every cycle so that the model tasks are elaborated once
  logic running;

  initial begin
    running = 1'b0;
    wait (running);
    forever begin
      #1;
      if (reset_armed) begin
        rst_n = 1'b0;
        reset_armed = 1'b0;
        reset_pulsing = 1'b1;
      end else if (reset_pulsing) begin
        rst_n = 1'b1;
        reset_pulsing = 1'b0;
        check_after_reset();
      end
      drive_inputs();
      @(negedge clk);
      sample ();
      @(posedge clk);
      now++;
      after_edge();
      if (reset_pulsing) reset_model();
    end
  end

  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  // Free CTA slots get new CTAs until the phase has run its count
  function automatic int free_cta();
    for (int c = 0; c < n_ctas; c++) begin
      logic used;
      used = 1'b0;
      for (int w = 0; w < n_warps; w++) begin
        if (tstate[w] != T_FREE && cta_of_warp[w] == c) used = 1'b1;
      end
      foreach (launch_queue_cta[i]) if (launch_queue_cta[i] == c) used = 1'b1;
      if (!used) return c;
    end
    return -1;
  endfunction

  function automatic int free_warps();
    int n;
    n = 0;
    for (int w = 0; w < n_warps; w++) if (tstate[w] == T_FREE) n++;
    return n - launch_queue.size();
  endfunction

  function automatic logic idle();
    for (int w = 0; w < n_warps; w++) if (tstate[w] != T_FREE) return 1'b0;
    return launch_queue.size() == 0 && outstanding.size() == 0;
  endfunction

  // With nothing in flight no memory-bound work may still be counted
  task automatic check_count_idle(string name);
    repeat (2) next_cycle();
    if (dut.mem_count + dut.mem_recent != 0) begin
      fail($sformatf("phase %s ended with %0d memory-bound instructions still counted", name,
                     dut.mem_count + dut.mem_recent));
    end
  endtask

  task automatic run_phase(string name, int new_limit, logic bypass, int ctas, int warps,
                           logic with_halt, logic with_kills);
    int start;
    int halt_at;
    ctx.active_limit = ACTIVE_LIMIT_W'(new_limit);
    ctx.rfc_bypass = bypass;
    limit = new_limit;
    ctas_left = ctas;
    cta_warps = warps;
    illegal_on = with_kills;
    start = now;
    halt_at = with_halt ? now + 3000 : -1;
    while (ctas_left > 0 || !idle()) begin
      int c;
      c = free_cta();
      if (ctas_left > 0 && c >= 0 && free_warps() >= cta_warps && bar_live[c] == 0) begin
        bar_arrived[c] = 0;
        queue_cta(c, cta_warps);
        ctas_left--;
      end
      if (with_kills && kill_request < 0 && $urandom_range(0, 2999) == 0) begin
        kill_request = $urandom_range(0, CTAS - 1);
      end
      if (now == halt_at) halt_on = 1'b1;
      if (withdraw_mode) drive_withdrawal();
      arm_reset();
      if (halt_seen && $urandom_range(0, 199) == 0) begin
        halt_on   = 1'b0;
        halt_seen = 1'b0;
      end
      next_cycle();
      if (now - start > PHASE_TIMEOUT) begin
        fail($sformatf("phase %s did not finish", name));
        for (int w = 0; w < n_warps; w++) begin
          $display(
              "w%0d tstate %0d pool %0d active %0d head %0d idx %0d/%0d out %0d ctrl %0d check %0d bar %0d slot %0d inflight %0d",
              w, tstate[w], dut.pool[w], ibuf.active[w], head_present[w], fetch_index[w],
              stream_len[w], outstanding_of(w), ctrl_wait[w], check_wait[w], bar_waiting[w],
              warp_slot[w], dut.inflight[w]);
        end
        $fatal(1, "FAIL: phase %s hung", name);
        break;
      end
    end
    halt_on   = 1'b0;
    halt_seen = 1'b0;
    fault_kills.delete();
    $display("phase %s done at cycle %0d: issued %0d, demotions %0d, slot assigns %0d, flushes %0d",
             name, now, stat_issued, stat_demotions, stat_promotions, stat_flushes);
    check_count_idle(name);
  endtask

  // Halt requests withdrawn at swept offsets. Even sweeps count the offset
  // from the request and so fall in the drain, odd sweeps count it from the
  // first cycle of the halt flush. About one request in four is set again
  // within two cycles of its withdrawal.
  localparam int unsigned WITHDRAW_OFFSETS = 12;
  localparam int unsigned HALT_DRAIN_STATE = 1;
  localparam int unsigned HALT_FLUSH_STATE = 2;

  task automatic drive_withdrawal();
    int offset;
    offset = withdraw_round % WITHDRAW_OFFSETS;
    if (!halt_on) begin
      if (withdraw_gap > 0) begin
        withdraw_gap--;
      end else begin
        halt_on = 1'b1;
        withdraw_from = (withdraw_round / WITHDRAW_OFFSETS) % 2 == 0 ? now : -1;
      end
      return;
    end
    if (withdraw_from < 0 && 32'(dut.halt_state) == HALT_FLUSH_STATE) withdraw_from = now;
    if (withdraw_from >= 0 && now - withdraw_from >= offset) begin
      if (32'(dut.halt_state) == HALT_DRAIN_STATE) stat_withdraw_drain++;
      if (32'(dut.halt_state) == HALT_FLUSH_STATE && dut.flush_busy != '0) stat_withdraw_flush++;
      halt_on = 1'b0;
      halt_seen = 1'b0;
      withdraw_round++;
      withdraw_gap = $urandom_range(0, 3) == 0 ? $urandom_range(0, 2) : $urandom_range(20, 150);
    end
  endtask

  // Design review S1: the pool is full of warps spinning on shared memory
  // while the warp they wait for is pending and ready.
  task automatic run_spin_phase();
    int start;
    int spin_limit;
    spin_limit = int'(aby_cfg_pkg::ACTIVE_DEFAULT);
    ctx.active_limit = ACTIVE_LIMIT_W'(spin_limit);
    ctx.rfc_bypass = 1'b0;
    limit = spin_limit;
    illegal_on = 1'b0;
    spin_count = 0;
    for (int w = 0; w < int'(SPIN_WARPS); w++) begin
      spinning[w] = 1'b1;
      launch_queue.push_back(w);
      launch_queue_cta.push_back(0);
    end
    start = now;
    while (!idle()) begin
      if (spin_count >= SPIN_RELEASE) begin
        for (int w = 0; w < int'(SPIN_WARPS); w++) begin
          if (spinning[w]) begin
            spinning[w]   = 1'b0;
            stream_len[w] = fetch_index[w] + (head_present[w] ? 1 : 0);
          end
        end
      end
      next_cycle();
      if (now - start > 20000) begin
        fail($sformatf(
             "spinning warps never let warp %0d run (%0d issued)", SPIN_WARPS - 1, spin_count));
        break;
      end
    end
    $display(
        "phase spin done at cycle %0d: last warp issued %0d while the others spun, demotions %0d",
        now, spin_count, stat_demotions);
  endtask

  // Design review R10: older warps whose stalls cover each other must not keep a
  // younger ready warp from issuing. Every warp has to make progress.
  task automatic run_fair_phase();
    int start;
    int base[WARPS];
    logic all_ran;
    ctx.active_limit = ACTIVE_LIMIT_W'(WARPS);
    ctx.rfc_bypass = 1'b0;
    limit = WARPS;
    illegal_on = 1'b0;
    for (int w = 0; w < n_warps; w++) begin
      spinning[w] = 1'b1;
      chained[w] = w != n_warps - 1;
      free_running[w] = w == n_warps - 1;
      base[w] = issued_total[w];
      launch_queue.push_back(w);
      launch_queue_cta.push_back(w / int'(WARPS_PER_CTA));
    end
    start   = now;
    all_ran = 1'b0;
    while (!idle()) begin
      if (!all_ran) begin
        all_ran = 1'b1;
        for (int w = 0; w < n_warps; w++) begin
          if (issued_total[w] - base[w] < 10) all_ran = 1'b0;
        end
      end
      if (all_ran) begin
        for (int w = 0; w < n_warps; w++) begin
          if (spinning[w]) begin
            spinning[w] = 1'b0;
            chained[w] = 1'b0;
            free_running[w] = 1'b0;
            stream_len[w] = fetch_index[w] + (head_present[w] ? 1 : 0);
          end
        end
      end
      next_cycle();
      if (now - start > 20000) begin
        for (int w = 0; w < n_warps; w++) begin
          $display("w%0d issued %0d", w, issued_total[w] - base[w]);
        end
        $fatal(1, "FAIL: a ready warp was kept from issuing");
      end
    end
    $display("phase fair done at cycle %0d: every warp issued at least 10", now);
  endtask

  // Directed phases: n warps of CTA 0 run their special streams until each has
  // issued min_issued instructions, then run to their exits
  task automatic run_directed_phase(string name, int new_limit, int n, int min_issued);
    int start;
    int base[WARPS];
    logic all_ran;
    ctx.active_limit = ACTIVE_LIMIT_W'(new_limit);
    ctx.rfc_bypass = 1'b0;
    limit = new_limit;
    illegal_on = 1'b0;
    for (int w = 0; w < n; w++) begin
      spinning[w] = 1'b1;
      base[w] = issued_total[w];
      launch_queue.push_back(w);
      launch_queue_cta.push_back(w / int'(WARPS_PER_CTA));
    end
    start   = now;
    all_ran = 1'b0;
    while (!idle()) begin
      if (!all_ran) begin
        all_ran = 1'b1;
        for (int w = 0; w < n; w++) begin
          if (issued_total[w] - base[w] < min_issued) all_ran = 1'b0;
        end
      end
      if (all_ran) begin
        for (int w = 0; w < n; w++) begin
          if (spinning[w]) begin
            spinning[w] = 1'b0;
            chained[w] = 1'b0;
            free_running[w] = 1'b0;
            mixed[w] = 1'b0;
            mem_heavy[w] = 1'b0;
            fp_only[w] = 1'b0;
            stream_len[w] = fetch_index[w] + (head_present[w] ? 1 : 0);
          end
        end
      end
      next_cycle();
      if (now - start > 60000) begin
        for (int w = 0; w < n; w++) begin
          $display("w%0d issued %0d pool %0d", w, issued_total[w] - base[w], dut.pool[w]);
        end
        $fatal(1, "FAIL: phase %s did not finish", name);
      end
    end
    $display("phase %s done at cycle %0d: demotions %0d, flushes %0d", name, now, stat_demotions,
             stat_flushes);
    check_count_idle(name);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("trace=%d", trace_warp)) trace_warp = -1;
    void'($urandom(seed));
    now = 0;
    errors = 0;
    kill_request = -1;
    fault_kills.delete();
    kill_driven = -1;
    halt_on = 1'b0;
    halt_seen = 1'b0;
    illegal_on = 1'b0;
    ready_percent = 90;
    bar_period = 0;
    since_demand = 1000;
    stat_idle_checks = 0;
    barrier_stall = 0;
    stat_bar_demotions = 0;
    stat_issued = 0;
    stat_demotions = 0;
    stat_promotions = 0;
    stat_promote_events = 0;
    stat_flushes = 0;
    stat_kills = 0;
    stat_faults = 0;
    stat_check_faults = 0;
    stat_behind = 0;
    stat_mem_full = 0;
    stat_check_cycle_picks = 0;
    stat_fp_only = 0;
    slow_checks = 1'b0;
    stat_halts = 0;
    withdraw_mode = 1'b0;
    withdraw_round = 0;
    withdraw_gap = 0;
    withdraw_from = -1;
    stat_withdraw_drain = 0;
    stat_withdraw_flush = 0;
    stat_dual = 0;
    stat_ends = 0;
    for (int w = 0; w < n_warps; w++) begin
      tstate[w] = T_FREE;
      cta_of_warp[w] = -1;
      head_present[w] = 1'b0;
      popped_stale[w] = 1'b0;
      head_uop[w] = '0;
      spinning[w] = 1'b0;
      chained[w] = 1'b0;
      free_running[w] = 1'b0;
      mixed[w] = 1'b0;
      mem_heavy[w] = 1'b0;
      fp_only[w] = 1'b0;
      slow_once[w] = 1'b0;
      idle_demoting[w] = 0;
      busy[w] = '0;
      stopped[w] = 1'b0;
      behind[w] = 0;
      wq_hold[w] = 0;
      warp_slot[w] = -1;
      issued_total[w] = 0;
      bar_waiting[w] = 1'b0;
      serial_quiet[w] = 3;
      simt.active_mask[w] = mask_t'({$urandom});
    end
    for (int s = 0; s < ISSUE_W; s++) begin
      last_pick_valid[s] = 1'b0;
      last_pick_warp[s]  = 0;
    end
    for (int s = 0; s < n_slots; s++) begin
      slot_owner[s] = -1;
      slot_flushing[s] = 1'b0;
    end
    for (int c = 0; c < n_ctas; c++) begin
      bar_arrived[c] = 0;
      bar_live[c] = 0;
    end
    ctx.kparam = '0;
    ctx.kernel_start = 1'b0;
    ctx.kernel_active = 1'b1;
    ctx.warp_valid = '0;
    ctx.warp_cta = '0;
    ctx.warp_index = '0;
    ctx.cta_id = '0;
    ctx.cta_smem_base = '0;
    ctx.warp_killed = '0;
    ctx.kill_cta = '0;
    ctx.l1_writes_pending = 1'b0;
    ctx.icache_idle = 1'b1;
    dbg.sel_warp = '0;
    dbg.sel_reg = '0;
    dbg.sel_lane = '0;
    dbg.rd_req = 1'b0;
    done.warp = '0;
    done.rd = '0;
    done.rd_en = '0;
    lsu.check_warp = '0;
    lsu.check_long = 1'b0;
    lsu.done_long = 1'b0;
    lsu.done_long_warp = '0;
    long_due = 1'b0;
    long_due_warp = '0;
    lsu.check_fault = 1'b0;
    lsu.mark_warp = '0;
    lsu.mark_rd = '0;
    simt.resolve_warp = '0;
    simt.exit_warp = '0;
    slot.flush_done_slot = '0;
    launch.warp = '0;
    launch.cta = '0;
    launch.pc = '0;
    launch.mask = '0;
    ctx.active_limit = ACTIVE_LIMIT_W'(aby_cfg_pkg::ACTIVE_DEFAULT);
    ctx.rfc_bypass = 1'b0;
    reset_armed = 1'b0;
    reset_pulsing = 1'b0;
    resets_left = 0;
    reset_next = 0;
    stat_resets = 0;
    stat_reset_inflight = 0;
    stat_reset_branches = 0;
    stat_reset_flushes = 0;
    rst_n = 1'b0;
    running = 1'b1;
    repeat (5) @(posedge clk);
    #2;
    rst_n = 1'b1;
    next_cycle();

    run_phase("default", int'(aby_cfg_pkg::ACTIVE_DEFAULT), 1'b0, 3 * CTAS, WARPS_PER_CTA, 1'b1,
              1'b1);
    run_phase("limit2", 2, 1'b0, CTAS, WARPS_PER_CTA, 1'b0, 1'b0);

    // Resets that hold rst_n low for one edge while issues, checks, branch
    // resolutions and slot flushes are in flight, with kills going on
    resets_left = RESET_COUNT;
    reset_next  = now + $urandom_range(20, 300);
    run_phase("reset", int'(aby_cfg_pkg::ACTIVE_DEFAULT), 1'b0, 3 * CTAS, WARPS_PER_CTA, 1'b0,
              1'b1);
    $display(
        "one-edge resets %0d with %0d instructions, %0d branches and %0d slot flushes in flight",
        stat_resets, stat_reset_inflight, stat_reset_branches, stat_reset_flushes);
    if (stat_resets != RESET_COUNT)
      fail($sformatf("only %0d of %0d resets", stat_resets, RESET_COUNT));
    if (stat_reset_branches == 0) fail("no reset met an unresolved branch");
    if (stat_reset_flushes == 0) fail("no reset met a slot flush");
    resets_left = 0;
    run_phase("all", WARPS, 1'b0, 2 * CTAS, WARPS_PER_CTA, 1'b0, 1'b0);
    run_phase("bypass", int'(aby_cfg_pkg::ACTIVE_DEFAULT), 1'b1, CTAS, WARPS_PER_CTA, 1'b0, 1'b0);

    // CTRL.HALT set and withdrawn before the halt completes, over the drain
    // and the flush, with demotions, exits and kills going on
    withdraw_mode = 1'b1;
    run_phase("withdraw", int'(aby_cfg_pkg::ACTIVE_DEFAULT), 1'b0, 2 * CTAS, WARPS_PER_CTA, 1'b0,
              1'b1);
    run_phase("withdraw_limit2", 2, 1'b0, 2 * CTAS, WARPS_PER_CTA, 1'b0, 1'b0);
    withdraw_mode = 1'b0;
    $display("halt withdrawals %0d, %0d in the drain, %0d during a slot flush", withdraw_round,
             stat_withdraw_drain, stat_withdraw_flush);
    if (withdraw_round < 2 * 2 * WITHDRAW_OFFSETS) begin
      fail($sformatf("only %0d halt withdrawals, fewer than two sweeps of each kind",
                     withdraw_round));
    end
    if (stat_withdraw_drain == 0) fail("no halt was withdrawn in the drain");
    if (stat_withdraw_flush == 0) fail("no halt was withdrawn during a slot flush");
    run_spin_phase();
    run_fair_phase();

    // Design review D3: CTAs larger than the active limit meet at a barrier
    // every 16 instructions. The pending half of a CTA has empty buffers, and
    // only demotions of the waiters let it reach the barrier.
    bar_period = 16;
    begin
      int demoted_before;
      demoted_before = stat_bar_demotions;
      run_phase("wide_barrier", int'(aby_cfg_pkg::ACTIVE_DEFAULT), 1'b0, 3,
                2 * int'(aby_cfg_pkg::ACTIVE_DEFAULT), 1'b0, 1'b0);
      run_phase("wide_barrier_limit2", 2, 1'b0, 3, 5, 1'b0, 1'b0);
      if (stat_bar_demotions == demoted_before) fail("no warp was demoted at a barrier");
    end

    // With every warp active a barrier waiter has no reason to leave
    begin
      int demoted_before;
      demoted_before = stat_bar_demotions;
      run_phase("wide_barrier_all", WARPS, 1'b0, 2, int'(aby_cfg_pkg::ACTIVE_DEFAULT) + 2, 1'b0,
                1'b0);
      if (stat_bar_demotions != demoted_before) begin
        fail(
            $sformatf(
            "%0d barrier waiters demoted with room in the pool", stat_bar_demotions - demoted_before
            ));
      end
    end
    bar_period = 0;

    // A shared load that completes while a global load is out must not leave
    // the demotion waiting for the global load
    for (int w = 0; w < 4; w++) mixed[w] = 1'b1;
    run_directed_phase("mixed", 2, 4, 12);

    // One victim drains slowly, and the second starved warp must get a
    // demotion of its own
    slow_once[0] = 1'b1;
    run_directed_phase("slow_victim", 2, 4, 20);

    // Every warp always ready at an active limit of two, so that nearly all
    // of them are starved at once and a promoted warp must keep its place
    // long enough to issue
    for (int w = 0; w < n_warps; w++) free_running[w] = 1'b1;
    begin
      int issued_before;
      int promoted_before;
      issued_before   = stat_issued;
      promoted_before = stat_promote_events;
      run_directed_phase("crowd", 2, n_warps, 10);
      if (stat_issued - issued_before < 8 * (stat_promote_events - promoted_before)) begin
        fail($sformatf(
             "crowded pool issued %0d instructions over %0d promotions",
             stat_issued - issued_before,
             stat_promote_events - promoted_before
             ));
      end
    end

    // A rarely free issue slot with every warp always ready
    ready_percent = 4;
    for (int w = 0; w < n_warps; w++) free_running[w] = 1'b1;
    run_directed_phase("narrow", WARPS, n_warps, 10);
    ready_percent = 90;

    // The load-store unit takes every memory instruction only after 100 to
    // 300 cycles, while five warps stream loads with two FMAs behind each and
    // three stream FMAs alone. Memory-bound work must stay within the
    // collectors it may take, and the FP warps must keep issuing.
    begin
      int full_before;
      int fp_before;
      int start;
      full_before = stat_mem_full;
      fp_before = stat_fp_only;
      start = now;
      slow_checks = 1'b1;
      for (int w = 0; w < 8; w++) begin
        mem_heavy[w] = w < 5;
        fp_only[w] = w >= 5;
      end
      run_directed_phase("refused", WARPS, 8, 12);
      slow_checks = 1'b0;
      $display("refused: %0d cycles with the limit reached, %0d FP-only picks in %0d cycles",
               stat_mem_full - full_before, stat_fp_only - fp_before, now - start);
      if (stat_mem_full - full_before < 100) fail("the memory-bound limit was never reached");
      if (stat_fp_only - fp_before < 3 * 12) fail("the FP-only warps did not issue");
    end

    $display("issued %0d (dual %0d), demotions %0d, slot assigns %0d, flushes %0d", stat_issued,
             stat_dual, stat_demotions, stat_promotions, stat_flushes);
    $display("kills %0d, illegal faults %0d, halts %0d, warp ends %0d, barrier demotions %0d",
             stat_kills, stat_faults, stat_halts, stat_ends, stat_bar_demotions);
    $display("issued behind an unchecked access %0d, faulting checks %0d", stat_behind,
             stat_check_faults);
    $display("picks behind an access in the cycle of its check %0d", stat_check_cycle_picks);
    if (stat_check_cycle_picks == 0) fail("no pick fell in the cycle of its warp's check");
    if (stat_demotions == 0) fail("no demotion was seen");
    if (stat_flushes == 0) fail("no slot flush was seen");
    if (stat_halts == 0) fail("the halt never completed");
    if (ISSUE_W > 1 && stat_dual == 0) fail("no dual issue was seen");
    if (stat_behind == 0) fail("nothing issued behind an unchecked access");
    if (stat_check_faults == 0) fail("no faulting address check was seen");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_sched");
    $finish;
  end

endmodule
