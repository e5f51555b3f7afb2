// Unit testbench of SIMT control against a stack model written from the ISA
module tb_simt;
  import aby_pkg::*;

  localparam int unsigned STACK_DEPTH = 16;
  localparam int unsigned WARPS_PER_CTA = (WARPS / CTAS < 3) ? WARPS / CTAS : 3;
  localparam int unsigned USED_CTAS = WARPS / WARPS_PER_CTA;
  localparam int unsigned RANDOM_CYCLES = 60000;
  localparam int unsigned TIMEOUT = 400;
  localparam int unsigned KILL_HOLD = 3 * WARPS + 20;
  localparam int unsigned LOOP_RUNS = 6;

  typedef enum logic [2:0] {
    W_FREE,
    W_IDLE,
    W_BUSY,
    W_BAR,
    W_KILLED
  } warp_state_e;

  typedef enum logic [1:0] {
    MODE_RANDOM,
    MODE_LOOP,
    MODE_OVERFLOW
  } mode_e;

  typedef struct {
    logic        divergent;
    logic [31:0] pc;
    mask_t       mask;
  } entry_t;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  aby_ctx_if ctx ();
  aby_launch_if launch ();
  aby_branch_if branch ();
  aby_simt_if sched ();
  aby_redirect_if redirect ();
  aby_fault_if fault ();
  aby_debug_if dbg ();

  aby_simt dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx.unit),
      .launch  (launch.sink),
      .branch  (branch.simt),
      .sched   (sched.simt),
      .redirect(redirect.simt),
      .fault   (fault.src),
      .dbg     (dbg.simt)
  );

  // Model state
  warp_state_e        state           [WARPS];
  mode_e              mode            [WARPS];
  mask_t              m_active        [WARPS];
  mask_t              m_live          [WARPS];
  logic        [31:0] m_pc            [WARPS];
  entry_t             m_stack         [WARPS] [STACK_DEPTH];
  int                 m_depth         [WARPS];
  int                 busy_cycles     [WARPS];
  int                 bar_arrived     [ CTAS];
  int                 bar_live        [ CTAS];
  int                 kill_timer      [ CTAS];
  logic               cta_dead        [ CTAS];
  logic               faulted         [WARPS];

  // Expected outputs
  logic               exp_redirect    [WARPS];
  logic        [31:0] exp_pc          [WARPS];
  logic               exp_resolve     [WARPS];
  mask_t              exp_mask        [WARPS];
  logic               exp_exit        [WARPS];
  logic               exp_fault       [WARPS];
  fault_e             exp_fault_cause [WARPS];
  logic        [31:0] exp_fault_pc    [WARPS];
  logic        [ 4:0] exp_fault_lane  [WARPS];

  // Last fault seen per warp
  fault_e             seen_fault_cause[WARPS];
  logic        [31:0] seen_fault_pc   [WARPS];
  logic        [ 4:0] seen_fault_lane [WARPS];

  // Loop program state
  int                 trips           [WARPS] [    THREADS];
  int                 iters           [WARPS] [    THREADS];
  int                 loop_max_depth  [WARPS];
  int                 loops_done;
  int                 overflow_faults;
  int                 misaligned_faults;
  int                 misaligned_untaken;
  int                 stat_ops        [   32];
  int                 stat_pops;
  int                 stat_exits;
  int                 stat_releases;
  int                 stat_cascades;
  int                 max_backlog;
  int                 errors;
  int unsigned        seed;

  localparam logic [31:0] LOOP_SSY = 32'h0000_0100;
  localparam logic [31:0] LOOP_TOP = 32'h0000_0104;
  localparam logic [31:0] LOOP_BRANCH = 32'h0000_0120;
  localparam logic [31:0] LOOP_SYNC = 32'h0000_0140;
  localparam logic [31:0] LOOP_EXIT = 32'h0000_0148;

  function automatic int cta_of(int w);
    return w / WARPS_PER_CTA;
  endfunction

  function automatic mask_t random_subset(mask_t mask);
    int unsigned choice;
    choice = $urandom_range(0, 7);
    if (choice < 2) return mask;
    if (choice < 4) return '0;
    if (choice == 4) return mask & (mask_t'(1) << $urandom_range(0, THREADS - 1));
    return mask & mask_t'({$urandom, $urandom});
  endfunction

  function automatic logic [4:0] lowest(mask_t mask);
    for (int i = 0; i < THREADS; i++) begin
      if (mask[i]) return 5'(i);
    end
    return '0;
  endfunction

  function automatic void fail(string text);
    $display("ERROR %0t: %s", $time, text);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // Resolve with a new PC and mask
  function automatic void expect_resolve(int w, logic [31:0] pc, mask_t mask);
    m_active[w] = mask;
    m_pc[w] = pc;
    exp_redirect[w] = 1'b1;
    exp_pc[w] = pc;
    exp_resolve[w] = 1'b1;
    exp_mask[w] = mask;
  endfunction

  function automatic void push(int w, logic divergent, logic [31:0] pc, mask_t mask,
                               logic [31:0] op_pc, output logic overflow);
    overflow = 1'b0;
    if (m_depth[w] == STACK_DEPTH) begin
      overflow = 1'b1;
      exp_fault[w] = 1'b1;
      exp_fault_cause[w] = FAULT_STACK;
      exp_fault_pc[w] = op_pc;
      exp_fault_lane[w] = lowest(m_active[w]);
      return;
    end
    m_stack[w][m_depth[w]] = '{divergent, pc, mask};
    m_depth[w]++;
  endfunction

  // A target that is not a multiple of 4 faults only for lanes that take it
  function automatic logic misaligned(int w, logic [31:0] pc, mask_t lanes, mask_t active,
                                      logic [31:0] targets[THREADS]);
    mask_t bad;
    mask_t bad_active;
    for (int i = 0; i < THREADS; i++) begin
      bad[i] = lanes[i] && targets[i][1:0] != '0;
      bad_active[i] = active[i] && targets[i][1:0] != '0;
    end
    if (bad == '0) begin
      if (bad_active != '0) misaligned_untaken++;
      return 1'b0;
    end
    exp_fault[w] = 1'b1;
    exp_fault_cause[w] = FAULT_MISALIGNED;
    exp_fault_pc[w] = pc;
    exp_fault_lane[w] = lowest(bad);
    return 1'b1;
  endfunction

  // SYNC semantics, also used by EXIT and an empty PRED
  function automatic void pop(int w, logic [31:0] op_pc);
    entry_t top;
    mask_t  mask;
    forever begin
      if (m_depth[w] == 0) begin
        expect_resolve(w, op_pc + 4, m_live[w]);
        return;
      end
      m_depth[w]--;
      stat_pops++;
      top  = m_stack[w][m_depth[w]];
      mask = top.mask & m_live[w];
      if (mask != '0) begin
        expect_resolve(w, top.divergent ? top.pc : top.pc + 4, mask);
        return;
      end
    end
  endfunction

  function automatic void release_cta(int c);
    for (int v = c * WARPS_PER_CTA; v < (c + 1) * WARPS_PER_CTA; v++) begin
      if (state[v] == W_BAR) begin
        state[v] = W_BUSY;
        busy_cycles[v] = 0;
        exp_resolve[v] = 1'b1;
        exp_mask[v] = m_active[v];
      end
    end
    bar_arrived[c] = 0;
    stat_releases++;
  endfunction

  // Apply one control instruction to the model and return the beat payload
  function automatic void model_op(int w, alu_op_e op, logic [31:0] pc, logic [31:0] imm,
                                   mask_t taken, logic [31:0] targets[THREADS]);
    mask_t        active;
    mask_t        group;
    logic  [31:0] target;
    logic  [31:0] relative[THREADS];
    logic         overflow;
    int           c;

    active = m_active[w];
    target = pc + imm;
    c = cta_of(w);
    stat_ops[op]++;
    state[w] = W_BUSY;
    busy_cycles[w] = 0;
    for (int i = 0; i < THREADS; i++) relative[i] = target;

    case (op)
      ALU_BEQ, ALU_BNE, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU: begin
        taken = taken & active;
        if (misaligned(w, pc, taken, active, relative)) begin
          return;
        end else if (taken == active) begin
          expect_resolve(w, target, active);
        end else if (taken == '0) begin
          expect_resolve(w, pc + 4, active);
        end else if (target > pc) begin
          push(w, 1'b1, pc + 4, active & ~taken, pc, overflow);
          if (!overflow) expect_resolve(w, target, taken);
        end else begin
          push(w, 1'b1, target, taken, pc, overflow);
          if (!overflow) expect_resolve(w, pc + 4, active & ~taken);
        end
      end
      ALU_JAL: begin
        if (!misaligned(w, pc, active, active, relative)) expect_resolve(w, target, active);
      end
      ALU_JALR: begin
        target = targets[lowest(active)];
        group  = '0;
        for (int i = 0; i < THREADS; i++) begin
          group[i] = active[i] && targets[i] == target;
        end
        if (misaligned(w, pc, group, active, targets)) begin
          return;
        end else if (group == active) begin
          expect_resolve(w, target, active);
        end else begin
          push(w, 1'b1, pc, active & ~group, pc, overflow);
          if (!overflow) expect_resolve(w, target, group);
        end
      end
      ALU_SSY: begin
        push(w, 1'b0, target, active, pc, overflow);
        if (!overflow) expect_resolve(w, pc + 4, active);
      end
      ALU_SYNC: pop(w, pc);
      ALU_PRED: begin
        if ((taken & active) != '0) begin
          expect_resolve(w, pc + 4, taken & active);
        end else begin
          pop(w, pc);
        end
      end
      ALU_EXIT: begin
        m_live[w] = m_live[w] & ~active;
        stat_exits++;
        if (m_live[w] == '0) begin
          exp_exit[w] = 1'b1;
          bar_live[c]--;
          if (bar_arrived[c] != 0 && bar_arrived[c] == bar_live[c]) release_cta(c);
        end else begin
          pop(w, pc);
        end
      end
      ALU_BAR: begin
        exp_redirect[w] = 1'b1;
        exp_pc[w] = pc + 4;
        m_pc[w] = pc + 4;
        state[w] = W_BAR;
        bar_arrived[c]++;
        if (bar_arrived[c] == bar_live[c]) release_cta(c);
      end
      default:  fail("model: unexpected op");
    endcase
  endfunction

  // Drivers
  task automatic idle_inputs();
    branch.valid   = 1'b0;
    launch.valid   = 1'b0;
    ctx.kill_valid = 1'b0;
  endtask

  // One-edge resets: rst_n is set low just after an edge and high again just
  // after the next one, and the model forgets every warp. The DUT must then
  // be empty and silent, which the monitor checks against the cleared model.
  localparam int unsigned RESET_COUNT = 12;

  int resets_left;
  int unsigned reset_next;
  int reset_beat;
  int stat_resets;
  int stat_reset_busy;
  int stat_reset_queued;
  int stat_reset_beats;

  task automatic reset_edge();
    int busy;
    busy = 0;
    for (int w = 0; w < WARPS; w++) busy += (state[w] == W_BUSY) ? 1 : 0;
    stat_resets++;
    stat_reset_busy += (busy != 0) ? 1 : 0;
    stat_reset_queued += (dut.queue_count != '0) ? 1 : 0;
    $display("reset at cycle %0d: %0d warps awaiting an outcome, %0d outcomes queued, beat %0d",
             negedges, busy, dut.queue_count, reset_beat);
    rst_n = 1'b0;
    reset_beat = -1;
    @(posedge clk);
    #1;
    idle_inputs();
    rst_n = 1'b1;
    for (int w = 0; w < WARPS; w++) begin
      state[w] = W_FREE;
      m_depth[w] = 0;
      busy_cycles[w] = 0;
      exp_redirect[w] = 1'b0;
      exp_resolve[w] = 1'b0;
      exp_exit[w] = 1'b0;
      exp_fault[w] = 1'b0;
      faulted[w] = 1'b0;
      mode[w] = MODE_RANDOM;
      if (dut.depth[w] != '0 || dut.alive[w]) begin
        fail($sformatf("warp %0d alive %0d depth %0d after reset", w, dut.alive[w], dut.depth[w]));
      end
    end
    for (int c = 0; c < CTAS; c++) begin
      kill_timer[c] = 0;
      cta_dead[c] = 1'b1;
      bar_arrived[c] = 0;
      bar_live[c] = 0;
    end
    ctx.warp_killed = '0;
    if (dut.queue_count != '0) fail("outcome queue not empty after reset");
    resets_left--;
    reset_next = negedges + $urandom_range(10, 400);
  endtask

  task automatic send_op(int w, alu_op_e op, logic [31:0] pc, logic [31:0] imm, mask_t taken,
                         logic [31:0] targets[THREADS]);
    mask_t mask;
    mask = m_active[w];
    model_op(w, op, pc, imm, taken, targets);
    for (int b = 0; b < BEATS; b++) begin
      branch.valid = 1'b1;
      branch.warp = warp_t'(w);
      branch.op = op;
      branch.pc = pc;
      branch.imm = imm;
      branch.mask = mask;
      branch.beat = beat_t'(b);
      for (int lane = 0; lane < LANES; lane++) begin
        branch.taken[lane]  = taken[b*LANES+lane] && mask[b*LANES+lane];
        branch.target[lane] = (op == ALU_JALR) ? targets[b*LANES+lane] : pc + imm;
      end
      if (b == reset_beat) begin
        stat_reset_beats++;
        reset_edge();
        return;
      end
      @(posedge clk);
      #1;
      idle_inputs();
    end
  endtask

  task automatic launch_cta(int c);
    mask_t mask;
    cta_dead[c] = 1'b0;
    bar_arrived[c] = 0;
    bar_live[c] = WARPS_PER_CTA;
    for (int w = c * WARPS_PER_CTA; w < (c + 1) * WARPS_PER_CTA; w++) begin
      mask = '1;
      if (w == (c + 1) * WARPS_PER_CTA - 1 && $urandom_range(0, 3) == 0) begin
        mask = mask_t'((64'd1 << $urandom_range(1, THREADS)) - 1);
      end
      launch.valid = 1'b1;
      launch.warp = warp_t'(w);
      launch.cta = cta_t'(c);
      launch.pc = 32'h1000 + 32'(w) * 32'h400;
      launch.mask = mask;
      ctx.warp_cta[w] = cta_t'(c);
      ctx.warp_killed[w] = 1'b0;
      m_active[w] = mask;
      m_live[w] = mask;
      m_pc[w] = launch.pc;
      m_depth[w] = 0;
      exp_redirect[w] = 1'b0;
      exp_resolve[w] = 1'b0;
      exp_exit[w] = 1'b0;
      exp_fault[w] = 1'b0;
      faulted[w] = 1'b0;
      mode[w] = MODE_RANDOM;
      @(posedge clk);
      #1;
      state[w] = W_IDLE;
      idle_inputs();
    end
  endtask

  task automatic kill_cta(int c);
    ctx.kill_valid = 1'b1;
    ctx.kill_cta   = cta_t'(c);
    for (int w = c * WARPS_PER_CTA; w < (c + 1) * WARPS_PER_CTA; w++) begin
      ctx.warp_killed[w] = 1'b1;
      state[w] = W_KILLED;
    end
    bar_arrived[c] = 0;
    kill_timer[c]  = KILL_HOLD;
    @(posedge clk);
    #1;
    idle_inputs();
  endtask

  // Random control instruction
  task automatic random_op(int w);
    int unsigned        kind;
    logic        [31:0] pc;
    logic        [31:0] imm;
    logic        [31:0] targets[THREADS];
    logic        [31:0] choices[      3];
    alu_op_e            op;

    pc  = m_pc[w] + 32'($urandom_range(0, 3) * 4);
    imm = 32'($urandom_range(1, 64) * 4);
    if ($urandom_range(0, 1) == 0) imm = -imm;
    if ($urandom_range(0, 15) == 0) imm = '0;
    for (int i = 0; i < 3; i++) choices[i] = 32'h8000 + 32'($urandom_range(0, 255) * 4);
    for (int i = 0; i < THREADS; i++) targets[i] = choices[$urandom_range(0, 2)];
    if ($urandom_range(0, 3) == 0) begin
      for (int i = 0; i < THREADS; i++) targets[i] = choices[0];
    end

    kind = $urandom_range(0, 99);
    if (m_depth[w] > 12 && kind < 50) kind = 40;
    if (kind < 30) begin
      op = alu_op_e'($urandom_range(int'(ALU_BEQ), int'(ALU_BGEU)));
    end else if (kind < 40) begin
      op = ALU_SSY;
      if (imm[31]) imm = -imm;
    end else if (kind < 60) begin
      op = ALU_SYNC;
    end else if (kind < 68) begin
      op = ALU_PRED;
    end else if (kind < 72) begin
      op = ALU_JAL;
    end else if (kind < 82) begin
      op = ALU_JALR;
    end else if (kind < 88) begin
      op = ALU_EXIT;
    end else if (kind < 93) begin
      op = ALU_BAR;
    end else begin
      op = ALU_BNE;
    end

    // Occasional misaligned targets, bit 1 only because encodings and JALR clear bit 0
    if ((op inside {ALU_BEQ, ALU_BNE, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU, ALU_JAL})
        && $urandom_range(0, 127) == 0) begin
      imm = imm + 32'd2;
    end
    if (op == ALU_JALR && $urandom_range(0, 47) == 0) begin
      logic [31:0] bent;
      bent = choices[$urandom_range(0, 2)];
      for (int i = 0; i < THREADS; i++) begin
        if (targets[i] == bent) targets[i] = bent | 32'd2;
      end
    end
    send_op(w, op, pc, imm, random_subset(m_active[w]), targets);
  endtask

  // Divergent loop: every lane runs its own trip count of the loop body
  task automatic loop_op(int w);
    logic  [31:0] targets[THREADS];
    mask_t        taken;
    for (int i = 0; i < THREADS; i++) targets[i] = '0;
    if (m_depth[w] > loop_max_depth[w]) loop_max_depth[w] = m_depth[w];
    case (m_pc[w])
      LOOP_SSY: begin
        send_op(w, ALU_SSY, LOOP_SSY, LOOP_SYNC - LOOP_SSY, '0, targets);
      end
      LOOP_TOP: begin
        taken = '0;
        for (int i = 0; i < THREADS; i++) begin
          if (m_active[w][i]) begin
            iters[w][i]++;
            taken[i] = iters[w][i] < trips[w][i];
          end
        end
        send_op(w, ALU_BNE, LOOP_BRANCH, LOOP_TOP - LOOP_BRANCH, taken, targets);
      end
      LOOP_BRANCH + 4: begin
        send_op(w, ALU_SYNC, LOOP_SYNC, '0, '0, targets);
      end
      LOOP_SYNC + 4: begin
        if (m_active[w] != m_live[w])
          fail($sformatf("loop warp %0d reconverged to %h", w, m_active[w]));
        for (int i = 0; i < THREADS; i++) begin
          if (m_live[w][i] && iters[w][i] != trips[w][i]) begin
            fail($sformatf("loop warp %0d lane %0d ran %0d of %0d", w, i, iters[w][i], trips[w][i]
                 ));
          end
        end
        if (loop_max_depth[w] > 2)
          fail($sformatf("loop warp %0d reached depth %0d", w, loop_max_depth[w]));
        loops_done++;
        mode[w] = MODE_RANDOM;
        send_op(w, ALU_EXIT, LOOP_EXIT, '0, '0, targets);
      end
      default: fail($sformatf("loop warp %0d at pc %h", w, m_pc[w]));
    endcase
  endtask

  task automatic start_loop(int w);
    logic [31:0] targets[THREADS];
    for (int i = 0; i < THREADS; i++) begin
      targets[i]  = LOOP_SSY;
      trips[w][i] = $urandom_range(1, 32);
      iters[w][i] = 0;
    end
    loop_max_depth[w] = 0;
    mode[w] = MODE_LOOP;
    send_op(w, ALU_JAL, m_pc[w], LOOP_SSY - m_pc[w], '0, targets);
  endtask

  task automatic overflow_op(int w);
    logic [31:0] targets[THREADS];
    for (int i = 0; i < THREADS; i++) targets[i] = '0;
    send_op(w, ALU_SSY, m_pc[w], 32'h40, '0, targets);
  endtask

  // Directed misaligned targets
  task automatic wait_outcome(int w);
    int cycles;
    cycles = 0;
    while (state[w] == W_BUSY && cycles < TIMEOUT) begin
      @(posedge clk);
      #1;
      cycles++;
    end
    if (state[w] == W_BUSY) fail($sformatf("directed: warp %0d got no outcome", w));
    repeat (20) @(posedge clk);
    #1;
  endtask

  task automatic expect_state(int w, logic fault_seen, mask_t active, int depth);
    if (faulted[w] != fault_seen) begin
      fail($sformatf("directed: warp %0d fault seen %0d, expected %0d", w, faulted[w], fault_seen));
    end
    if (sched.active_mask[w] != active || int'(dut.depth[w]) != depth) begin
      fail($sformatf("directed: warp %0d active %h depth %0d, expected %h %0d", w,
                     sched.active_mask[w], dut.depth[w], active, depth));
    end
  endtask

  task automatic expect_fault(int w, logic [31:0] pc, int lane);
    if (seen_fault_cause[w] != FAULT_MISALIGNED || seen_fault_pc[w] != pc
        || int'(seen_fault_lane[w]) != lane) begin
      fail($sformatf("directed: warp %0d fault %s pc %h lane %0d, expected misaligned %h lane %0d",
                     w, seen_fault_cause[w].name(), seen_fault_pc[w], seen_fault_lane[w], pc, lane));
    end
  endtask

  task automatic directed_misaligned();
    logic [31:0] targets[THREADS];
    logic [31:0] base;
    int          w;

    for (int i = 0; i < THREADS; i++) targets[i] = '0;

    // Divergent forward branch under an SSY, lanes 20 to 23 taken
    w = 0;
    base = m_pc[w];
    send_op(w, ALU_SSY, base, 32'h100, '0, targets);
    wait_outcome(w);
    send_op(w, ALU_BNE, base + 4, 32'h22, mask_t'(32'h00F0_0000), targets);
    wait_outcome(w);
    expect_state(w, 1'b1, '1, 1);
    expect_fault(w, base + 4, 20);

    // Untaken misaligned branch, then a JALR whose upper group is misaligned
    w = WARPS_PER_CTA;
    base = m_pc[w];
    send_op(w, ALU_BEQ, base, 32'h42, '0, targets);
    wait_outcome(w);
    expect_state(w, 1'b0, '1, 0);
    for (int i = 0; i < THREADS; i++) targets[i] = (i < 16) ? 32'h8000 : 32'h8042;
    send_op(w, ALU_JALR, base + 4, '0, '0, targets);
    wait_outcome(w);
    expect_state(w, 1'b0, mask_t'(32'h0000_FFFF), 1);

    // The pushed lanes run the JALR again and fault on their own target
    send_op(w, ALU_SYNC, 32'h8000, '0, '0, targets);
    wait_outcome(w);
    expect_state(w, 1'b0, mask_t'(32'hFFFF_0000), 0);
    send_op(w, ALU_JALR, base + 4, '0, '0, targets);
    wait_outcome(w);
    expect_state(w, 1'b1, mask_t'(32'hFFFF_0000), 0);
    expect_fault(w, base + 4, 16);

    // JAL with lanes 0 to 7 predicated off
    w = 2 * WARPS_PER_CTA;
    base = m_pc[w];
    send_op(w, ALU_PRED, base, '0, mask_t'(32'hFFFF_FF00), targets);
    wait_outcome(w);
    send_op(w, ALU_JAL, base + 4, 32'h12, '0, targets);
    wait_outcome(w);
    expect_state(w, 1'b1, mask_t'(32'hFFFF_FF00), 0);
    expect_fault(w, base + 4, 8);

    // On a full stack a misaligned divergent branch faults as misaligned
    w = 3 * WARPS_PER_CTA;
    base = m_pc[w];
    for (int k = 0; k < STACK_DEPTH; k++) begin
      send_op(w, ALU_SSY, base + 32'(4 * k), 32'h100, '0, targets);
      wait_outcome(w);
    end
    send_op(w, ALU_BLT, base + 32'h40, -32'sd62, mask_t'(32'h0000_0006), targets);
    wait_outcome(w);
    expect_state(w, 1'b1, '1, STACK_DEPTH);
    expect_fault(w, base + 32'h40, 1);

    for (int c = 0; c < 4; c++) kill_cta(c);
  endtask

  // A faulting instruction leaves the masks and the stack as the model has them
  function automatic void check_untouched(int w);
    entry_t top;
    if (sched.active_mask[w] != m_active[w] || dut.live[w] != m_live[w]) begin
      fail($sformatf("faulted warp %0d active %h live %h, model %h %h", w, sched.active_mask[w],
                     dut.live[w], m_active[w], m_live[w]));
    end
    if (int'(dut.depth[w]) != m_depth[w]) begin
      fail($sformatf("faulted warp %0d depth %0d, model %0d", w, dut.depth[w], m_depth[w]));
    end else if (m_depth[w] > 0) begin
      top = m_stack[w][m_depth[w]-1];
      if (dut.top[w].divergent != top.divergent || dut.top[w].pc != top.pc
          || dut.top[w].mask != top.mask) begin
        fail($sformatf("faulted warp %0d stack top %h %h, model %h %h", w, dut.top[w].pc,
                       dut.top[w].mask, top.pc, top.mask));
      end
    end
  endfunction

  // Outcome to redirect latency: the last beat, then the gathered record,
  // which goes straight to the engine when nothing is queued
  localparam int unsigned REDIRECT_LATENCY = 2;
  int unsigned negedges;
  int unsigned sent_at[WARPS];
  int unsigned redirect_latency_min = TIMEOUT;
  int unsigned redirect_at_min;
  int unsigned redirects_timed;

  // Output monitor
  always @(negedge clk) begin
    negedges++;
    if (rst_n) begin
      if (branch.valid && 32'(branch.beat) == BEATS - 1) begin
        sent_at[branch.warp] = negedges;
      end
      if (redirect.valid) begin
        int unsigned latency;
        latency = negedges - sent_at[redirect.warp];
        redirects_timed++;
        if (latency < redirect_latency_min) begin
          redirect_latency_min = latency;
          redirect_at_min = 0;
        end
        if (latency == redirect_latency_min) redirect_at_min++;
      end
      if (dut.cascade_valid) stat_cascades++;
      if (int'(dut.queue_count) > max_backlog) max_backlog = int'(dut.queue_count);
      if (redirect.valid && state[redirect.warp] != W_KILLED) begin
        if (!exp_redirect[redirect.warp]) begin
          fail($sformatf("unexpected redirect of warp %0d", redirect.warp));
        end else if (redirect.pc != exp_pc[redirect.warp]) begin
          fail($sformatf(
               "warp %0d redirect %h, model %h", redirect.warp, redirect.pc, exp_pc[redirect.warp]
               ));
        end
        exp_redirect[redirect.warp] = 1'b0;
      end
      if (sched.resolve_valid && state[sched.resolve_warp] != W_KILLED) begin
        if (!exp_resolve[sched.resolve_warp]) begin
          fail($sformatf("unexpected resolve of warp %0d", sched.resolve_warp));
        end else if (sched.active_mask[sched.resolve_warp] != exp_mask[sched.resolve_warp]) begin
          fail($sformatf(
               "warp %0d active %h, model %h",
               sched.resolve_warp,
               sched.active_mask[sched.resolve_warp],
               exp_mask[sched.resolve_warp]
               ));
        end
        exp_resolve[sched.resolve_warp] = 1'b0;
      end
      if (sched.exit_valid && state[sched.exit_warp] != W_KILLED) begin
        if (!exp_exit[sched.exit_warp]) begin
          fail($sformatf("unexpected exit of warp %0d", sched.exit_warp));
        end
        exp_exit[sched.exit_warp] = 1'b0;
        state[sched.exit_warp] = W_FREE;
      end
      if (fault.valid && state[fault.warp] != W_KILLED) begin
        if (!exp_fault[fault.warp]) begin
          fail($sformatf("unexpected fault %s of warp %0d", fault.cause.name(), fault.warp));
        end else if (fault.cause != exp_fault_cause[fault.warp]
                     || fault.pc != exp_fault_pc[fault.warp]
                     || fault.lane != exp_fault_lane[fault.warp]) begin
          fail($sformatf(
               "warp %0d fault %s pc %h lane %0d, model %s pc %h lane %0d",
               fault.warp,
               fault.cause.name(),
               fault.pc,
               fault.lane,
               exp_fault_cause[fault.warp].name(),
               exp_fault_pc[fault.warp],
               exp_fault_lane[fault.warp]
               ));
        end
        check_untouched(int'(fault.warp));
        exp_fault[fault.warp] = 1'b0;
        faulted[fault.warp] = 1'b1;
        seen_fault_cause[fault.warp] = fault.cause;
        seen_fault_pc[fault.warp] = fault.pc;
        seen_fault_lane[fault.warp] = fault.lane;
        if (fault.cause == FAULT_MISALIGNED) misaligned_faults++;
        else overflow_faults++;
      end

      for (int w = 0; w < WARPS; w++) begin
        if (state[w] == W_BUSY && !exp_redirect[w] && !exp_resolve[w] && !exp_exit[w]
            && !exp_fault[w]) begin
          state[w] = W_IDLE;
        end
        if (state[w] == W_BUSY) begin
          busy_cycles[w]++;
          if (busy_cycles[w] > TIMEOUT) begin
            fail($sformatf("warp %0d waits for its outcome", w));
            busy_cycles[w] = 0;
          end
        end
        if (state[w] == W_IDLE && m_depth[w] != int'(dut.depth[w])) begin
          fail($sformatf("warp %0d depth %0d, model %0d", w, dut.depth[w], m_depth[w]));
          m_depth[w] = int'(dut.depth[w]);
        end
      end
    end
  end

  // Stimulus
  int faulted_cta;
  int loops_started;
  int directed_faults;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    loops_done = 0;
    loops_started = 0;
    overflow_faults = 0;
    misaligned_faults = 0;
    misaligned_untaken = 0;
    stat_pops = 0;
    stat_exits = 0;
    stat_releases = 0;
    stat_cascades = 0;
    max_backlog = 0;
    for (int i = 0; i < 32; i++) stat_ops[i] = 0;
    resets_left = 0;
    reset_next = 0;
    reset_beat = -1;
    stat_resets = 0;
    stat_reset_busy = 0;
    stat_reset_queued = 0;
    stat_reset_beats = 0;
    rst_n = 1'b0;
    ctx.kparam = '0;
    ctx.kparam.warps_per_cta = 6'(WARPS_PER_CTA);
    ctx.kill_cta = '0;
    ctx.warp_killed = '0;
    ctx.warp_cta = '0;
    dbg.sel_warp = '0;
    branch.warp = '0;
    branch.op = ALU_NOP;
    branch.pc = '0;
    branch.imm = '0;
    branch.mask = '0;
    branch.beat = '0;
    branch.taken = '0;
    branch.target = '0;
    launch.warp = '0;
    launch.cta = '0;
    launch.pc = '0;
    launch.mask = '0;
    idle_inputs();
    for (int w = 0; w < WARPS; w++) begin
      state[w] = W_FREE;
      m_depth[w] = 0;
      exp_redirect[w] = 1'b0;
      exp_resolve[w] = 1'b0;
      exp_exit[w] = 1'b0;
      exp_fault[w] = 1'b0;
      faulted[w] = 1'b0;
      mode[w] = MODE_RANDOM;
    end
    for (int c = 0; c < CTAS; c++) begin
      kill_timer[c] = 0;
      cta_dead[c]   = 1'b1;
    end
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    for (int c = 0; c < USED_CTAS; c++) launch_cta(c);
    directed_misaligned();
    directed_faults = misaligned_faults;
    resets_left = RESET_COUNT;
    reset_next = negedges + $urandom_range(RANDOM_CYCLES / 8, RANDOM_CYCLES / 4);

    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      int unsigned start;
      int          w;

      // Kill the CTA of a warp that overflowed, relaunch ended CTAs
      faulted_cta = -1;
      for (int v = 0; v < WARPS; v++) begin
        if (faulted[v] && state[v] != W_KILLED) begin
          faulted_cta = cta_of(v);
        end
      end
      if (faulted_cta >= 0) begin
        kill_cta(faulted_cta);
        continue;
      end
      for (int c = 0; c < USED_CTAS; c++) begin
        logic all_free;
        all_free = 1'b1;
        for (int v = c * WARPS_PER_CTA; v < (c + 1) * WARPS_PER_CTA; v++) begin
          if (state[v] != W_FREE && state[v] != W_KILLED) all_free = 1'b0;
        end
        if (kill_timer[c] > 0) begin
          kill_timer[c]--;
          all_free = (kill_timer[c] == 0);
        end
        if (all_free && !cta_dead[c]) begin
          cta_dead[c]   = 1'b1;
          kill_timer[c] = 0;
        end
      end
      begin
        int relaunch;
        relaunch = -1;
        for (int c = 0; c < USED_CTAS; c++) begin
          if (cta_dead[c] && kill_timer[c] == 0) relaunch = c;
        end
        if (relaunch >= 0) begin
          launch_cta(relaunch);
          continue;
        end
      end

      // One-edge resets in turn with an outcome awaited, with outcomes
      // queued and in the middle of an instruction's beats
      if (resets_left > 0 && negedges >= reset_next && reset_beat < 0) begin
        logic busy;
        busy = 1'b0;
        for (int v = 0; v < WARPS; v++) if (state[v] == W_BUSY) busy = 1'b1;
        case (resets_left % 3)
          0: begin
            if (busy) begin
              reset_edge();
              continue;
            end
          end
          1: begin
            if (dut.queue_count != '0 || negedges > reset_next + 2000) begin
              reset_edge();
              continue;
            end
          end
          default: reset_beat = $urandom_range(0, BEATS - 1);
        endcase
      end

      // Issue one control instruction of an idle warp
      if ($urandom_range(0, 9) < 2) begin
        @(posedge clk);
        #1;
        continue;
      end
      start = $urandom_range(0, WARPS - 1);
      w = -1;
      for (int i = 0; i < WARPS; i++) begin
        int v;
        v = (start + i) % WARPS;
        if (state[v] == W_IDLE) begin
          w = v;
          break;
        end
      end
      if (w < 0) begin
        @(posedge clk);
        #1;
        continue;
      end

      if (mode[w] == MODE_RANDOM && loops_started < LOOP_RUNS * 4 && m_depth[w] == 0
          && m_active[w] == m_live[w] && $urandom_range(
              0, 19
          ) == 0) begin
        loops_started++;
        start_loop(w);
      end else if (mode[w] == MODE_RANDOM && overflow_faults < 3 && m_depth[w] == 0
                   && $urandom_range(
              0, 199
          ) == 0) begin
        mode[w] = MODE_OVERFLOW;
        overflow_op(w);
      end else if (mode[w] == MODE_LOOP) begin
        loop_op(w);
      end else if (mode[w] == MODE_OVERFLOW) begin
        overflow_op(w);
      end else begin
        random_op(w);
      end
    end

    repeat (TIMEOUT) @(posedge clk);
    $display(
        "ops: branch %0d ssy %0d sync %0d pred %0d jal %0d jalr %0d exit %0d bar %0d",
        stat_ops[ALU_BEQ] + stat_ops[ALU_BNE] + stat_ops[ALU_BLT] + stat_ops[ALU_BGE] + stat_ops[ALU_BLTU] + stat_ops[ALU_BGEU],
        stat_ops[ALU_SSY], stat_ops[ALU_SYNC], stat_ops[ALU_PRED], stat_ops[ALU_JAL],
        stat_ops[ALU_JALR], stat_ops[ALU_EXIT], stat_ops[ALU_BAR]);
    $display("pops %0d, exits %0d, barrier releases %0d, loops %0d, overflow faults %0d",
             stat_pops, stat_exits, stat_releases, loops_done, overflow_faults);
    $display("misaligned faults %0d (%0d directed), misaligned targets no lane took %0d",
             misaligned_faults, directed_faults, misaligned_untaken);
    $display("pops through empty entries %0d, deepest outcome queue %0d", stat_cascades,
             max_backlog);
    $display("outcome to redirect: %0d of %0d redirects at the minimum of %0d cycles",
             redirect_at_min, redirects_timed, redirect_latency_min);
    if (redirect_latency_min != REDIRECT_LATENCY || redirect_at_min == 0) begin
      fail($sformatf("shortest outcome to redirect %0d cycles, expected %0d",
                     redirect_latency_min, REDIRECT_LATENCY));
    end
    $display(
        "one-edge resets %0d: %0d with an outcome awaited, %0d with outcomes queued, %0d between beats",
        stat_resets, stat_reset_busy, stat_reset_queued, stat_reset_beats);
    if (stat_resets != RESET_COUNT || stat_reset_busy == 0 || stat_reset_queued == 0
        || stat_reset_beats == 0) begin
      fail("a one-edge reset case was never reached");
    end
    if (stat_cascades == 0) fail("no pop went through an empty entry");
    if (loops_done < LOOP_RUNS) fail($sformatf("only %0d divergent loops ran", loops_done));
    if (overflow_faults == 0) fail("no stack overflow was seen");
    if (misaligned_faults == directed_faults) fail("no random misaligned fault was seen");
    if (misaligned_untaken == 0) fail("no misaligned target went untaken");
    if (stat_releases == 0) fail("no barrier released");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_simt");
    $finish;
  end

endmodule
