// Fetch unit testbench: instruction memory with random fill latency, a random
// scheduler that pops, resolves control instructions, redirects and changes the
// active set, and a reference decoder for every popped instruction
module tb_fetch;
  import aby_pkg::*;
  import tb_fetch_ref_pkg::*;

  localparam logic [31:0] CODE_BASE = 32'h0002_0000;
  localparam int unsigned MEM_WORDS = 16384;
  localparam logic [31:0] CODE_END = CODE_BASE + 32'(MEM_WORDS * 4);
  localparam logic [31:0] PROBE_BASE = 32'h0040_0000;
  localparam int unsigned WORDS_PER_LINE = LINE_BYTES / 4;
  localparam int unsigned ERR_LINE_PERIOD = 23;
  localparam int unsigned ERR_LINE_PHASE = 7;
  localparam int unsigned TIMEOUT = 400000;
  localparam int unsigned LOOP_WARPS = 4;
  localparam int unsigned LOOP_BYTES = 96;
  localparam int unsigned SET_STRIDE = 4096;
  localparam int unsigned EVICT_SET = 6;
  localparam int unsigned DROP_LATENCY = 4;
  localparam int unsigned LOOP_MIN_POPS = 100;

  logic clk;
  logic rst_n;

  aby_ctx_if ctx ();
  aby_launch_if launch ();
  aby_ibuf_if ibuf ();
  aby_redirect_if redirect ();
  aby_ifill_if ifill ();
  aby_debug_if dbg ();

  aby_fetch u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .ctx     (ctx),
      .launch  (launch),
      .ibuf    (ibuf),
      .redirect(redirect),
      .ifill   (ifill),
      .dbg     (dbg)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Instruction memory
  logic [31:0] mem[MEM_WORDS];
  logic [31:0] prog[MEM_WORDS];
  int prog_len;
  int generation;
  pattern_t table_q[$];

  function automatic bit line_err(logic [31:0] addr);
    int line;
    if (addr < CODE_BASE || addr >= CODE_END) begin
      return 1'b0;
    end
    line = int'((addr - CODE_BASE) / LINE_BYTES);
    return (line * WORDS_PER_LINE >= prog_len) && (line % ERR_LINE_PERIOD == ERR_LINE_PHASE);
  endfunction

  // The probe line is never cached before the kernel-start test and changes with generation
  function automatic logic [31:0] mem_read(logic [31:0] addr);
    if (addr >= PROBE_BASE && addr < PROBE_BASE + LINE_BYTES) begin
      return (generation == 0) ? 32'h00100093 : 32'h00200113;
    end
    if (addr < CODE_BASE || addr >= CODE_END) begin
      return 32'h0;
    end
    return mem[(addr-CODE_BASE)>>2];
  endfunction

  // Mutate a program word in one field, or make a random word
  function automatic logic [31:0] mutate(logic [31:0] word);
    logic [31:0] r;
    r = $urandom;
    unique case ($urandom_range(
        0, 9
    ))
      0: return {word[31:12], r[4:0], word[6:0]};
      1: return {word[31:20], r[4:0], word[14:0]};
      2: return {word[31:25], r[4:0], word[19:0]};
      3: return {word[31:15], r[2:0], word[11:0]};
      4: return {r[6:0], word[24:0]};
      5: return {r[4:0], word[26:0]};
      6: return {r[31:7], word[6:0]};
      7: return {r[31:2], 2'b11};
      8: return r;
      default: return word;
    endcase
  endfunction

  task automatic build_memory(int rotate);
    for (int i = 0; i < MEM_WORDS; i++) begin
      if (i < prog_len) begin
        mem[i] = prog[(i+rotate)%prog_len];
      end else begin
        mem[i] = mutate(prog[$urandom_range(0, prog_len-1)]);
      end
    end
  endtask

  // Fill responder
  typedef enum int {
    FILL_IDLE,
    FILL_LATENCY,
    FILL_BEATS
  } fill_state_e;

  fill_state_e fill_state;
  logic [31:0] fill_words[WORDS_PER_LINE];
  bit fill_err_line;
  int fill_delay;
  int fill_beat;
  int fill_accepts;
  bit slow_next;
  bit probe_accepted;
  int ready_percent;

  always @(negedge clk) begin
    bit ready;

    ifill.resp_valid = 1'b0;
    ifill.resp_last = 1'b0;
    ifill.resp_err = 1'b0;
    ifill.resp_beat = '0;
    ifill.resp_data = 'x;
    ready = ($urandom_range(0, 99) < ready_percent);

    if (!rst_n) begin
      fill_state = FILL_IDLE;
      ready = 1'b0;
    end else begin
      unique case (fill_state)
        FILL_IDLE: begin
          if (ifill.req_valid && ready) begin
            logic [31:0] base;
            base = {ifill.req_line, 7'b0};
            for (int i = 0; i < WORDS_PER_LINE; i++) begin
              fill_words[i] = mem_read(base + 32'(4 * i));
            end
            fill_err_line = line_err(base);
            fill_delay = slow_next ? 300 : $urandom_range(2, 40);
            if (base == PROBE_BASE) begin
              probe_accepted = 1'b1;
            end
            slow_next = 1'b0;
            fill_beat = 0;
            fill_accepts++;
            fill_state = FILL_LATENCY;
          end
        end
        FILL_LATENCY: begin
          ready = 1'b0;
          fill_delay--;
          if (fill_delay <= 0) begin
            fill_state = FILL_BEATS;
          end
        end
        default: begin
          ready = 1'b0;
          if ($urandom_range(0, 99) < beat_percent) begin
            ifill.resp_valid = 1'b1;
            ifill.resp_beat  = 2'(fill_beat);
            ifill.resp_last  = (fill_beat == 3);
            ifill.resp_err   = fill_err_line && (fill_beat == 2);
            for (int i = 0; i < 8; i++) begin
              ifill.resp_data[32*i+:32] = fill_words[8*fill_beat+i];
            end
            fill_beat++;
            if (fill_beat == 4) begin
              fill_state = FILL_IDLE;
            end
          end
        end
      endcase
    end
    ifill.req_ready = ready;
  end

  // Scheduler model
  logic [31:0] exp_pc[WARPS];
  bit started[WARPS];
  int pops[WARPS];
  bit sched_on;
  bit redirects_on;
  int redirect_percent;
  int checked;
  int redirects;
  int why_seen[WHY_COUNT];
  bit op_seen[4][64];
  int dual_fetch;
  int guess_squashes;
  int guess_pairs;
  int guess_chains;
  int hit_under_miss;
  int probe_pops;
  int cycle;
  typedef struct {
    int warp;
    logic [31:0] pc;
  } forced_t;

  forced_t forced_q[$];

  // Control instructions waiting for their resolution, and the measured
  // resolve-to-head latency of kept and dropped guesses
  bit pending[WARPS];
  logic [31:0] guess_of[WARPS];
  logic [31:0] other_of[WARPS];
  int due[WARPS];
  int resolved_at[WARPS];
  bit resolved_kept[WARPS];
  bit resolved_open[WARPS];
  int keep_count;
  int keep_latency_max;
  int drop_count;
  int drop_latency_min;
  int drop_latency_sum;
  int drop_at_min;
  bit loop_on;
  logic [31:0] loop_base[LOOP_WARPS];
  int beat_percent;
  bit dbg_manual;
  bit dbg_armed;
  logic [31:0] dbg_expected;
  bit probe_waiting;
  int loop_pops[LOOP_WARPS];

  task automatic fail(string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    $fatal(1, msg);
  endtask

  function automatic logic [31:0] random_target();
    if ($urandom_range(0, 99) < 60) begin
      return CODE_BASE + 32'(4 * $urandom_range(0, prog_len - 1));
    end
    return CODE_BASE + 32'(4 * $urandom_range(0, MEM_WORDS - 64));
  endfunction

  task automatic check_head(int w);
    uop_t got;
    uop_t want;
    why_e why;
    logic [31:0] word;

    got = ibuf.head[w];
    if (got.pc !== exp_pc[w]) begin
      fail($sformatf("warp %0d head pc %h, expected %h", w, got.pc, exp_pc[w]));
    end
    word = mem_read(got.pc);
    want = ref_decode(table_q, word, got.pc, line_err(got.pc), int'(ctx.kparam.nx),
                      int'(ctx.kparam.nf), why);
    if (got !== want) begin
      $display("instr %h pc %h nx %0d nf %0d why %s", word, got.pc, ctx.kparam.nx, ctx.kparam.nf,
               why.name());
      $display("  got  unit %0d op %0d rm %0d size %0d rs %0d/%0d/%0d rd %0d en %b%b%b%b fp %b",
               got.unit, got.op, got.rm, got.size, got.rs1, got.rs2, got.rs3, got.rd, got.rs1_en,
               got.rs2_en, got.rs3_en, got.rd_en, got.rd_fp);
      $display("       imm %h use %b ctrl %b csr %b mem %b acc %b dead %b/%b ill %b", got.imm,
               got.use_imm, got.is_ctrl, got.is_csr, got.is_mem, got.fma_acc, got.dead,
               got.dead_en, got.illegal);
      $display("  want unit %0d op %0d rm %0d size %0d rs %0d/%0d/%0d rd %0d en %b%b%b%b fp %b",
               want.unit, want.op, want.rm, want.size, want.rs1, want.rs2, want.rs3, want.rd,
               want.rs1_en, want.rs2_en, want.rs3_en, want.rd_en, want.rd_fp);
      $display("       imm %h use %b ctrl %b csr %b mem %b acc %b dead %b/%b ill %b", want.imm,
               want.use_imm, want.is_ctrl, want.is_csr, want.is_mem, want.fma_acc, want.dead,
               want.dead_en, want.illegal);
      fail($sformatf("warp %0d decode mismatch at %h", w, got.pc));
    end
    why_seen[why]++;
    if (!want.illegal) begin
      op_seen[want.unit][want.op] = 1'b1;
    end
    if (got.pc >= PROBE_BASE && got.pc < PROBE_BASE + LINE_BYTES) begin
      probe_pops++;
      probe_waiting = 1'b0;
    end
    checked++;
    pops[w]++;
    exp_pc[w] = got.pc + 32'd4;
    if (want.is_ctrl) begin
      logic [31:0] target;
      bit taken_guess;
      target = got.pc + ((word[6:0] == 7'b1101111) ? {{11{word[31]}}, word[31], word[19:12],
          word[20], word[30:21], 1'b0} : {{19{word[31]}}, word[31], word[7], word[30:25],
          word[11:8], 1'b0});
      taken_guess = (word[6:0] == 7'b1101111) || ((word[6:0] == 7'b1100011) && word[31]);
      pending[w] = 1'b1;
      guess_of[w] = taken_guess ? target : got.pc + 32'd4;
      other_of[w] = taken_guess ? got.pc + 32'd4 : target;
      due[w] = cycle + $urandom_range(2, 16);
      exp_pc[w] = 'x;
    end
  endtask

  function automatic bit in_loop(int w, logic [31:0] pc);
    return (pc >= loop_base[w]) && (pc < loop_base[w] + LOOP_BYTES) && (pc[1:0] == '0);
  endfunction

  // Resolution PC: the guess, the other path or anywhere, always aligned. A
  // looping warp stays in its loop.
  function automatic logic [31:0] resolve_pc(int w);
    int pick;
    pick = $urandom_range(0, 99);
    if (loop_on && w < LOOP_WARPS) begin
      if (pick < 70 && in_loop(w, guess_of[w])) begin
        return guess_of[w];
      end
      return in_loop(w, other_of[w]) ? other_of[w] : loop_base[w];
    end
    if (pick < 55 && guess_of[w][1:0] == '0) begin
      return guess_of[w];
    end
    if (pick < 80 && other_of[w][1:0] == '0 && other_of[w] != guess_of[w]) begin
      return other_of[w];
    end
    return random_target();
  endfunction

  // Latency from a resolution to the warp's next head
  always @(negedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < WARPS; w++) begin
        if (resolved_open[w] && ibuf.head_valid[w]) begin
          int latency;
          latency = cycle - resolved_at[w];
          resolved_open[w] = 1'b0;
          if (resolved_kept[w]) begin
            keep_count++;
            if (latency != 1) begin
              fail($sformatf("warp %0d kept guess reached the head after %0d cycles", w, latency));
            end
            keep_latency_max = (latency > keep_latency_max) ? latency : keep_latency_max;
          end else begin
            drop_count++;
            drop_latency_sum += latency;
            if (latency < drop_latency_min) begin
              drop_latency_min = latency;
              drop_at_min = 0;
            end
            if (latency == drop_latency_min) begin
              drop_at_min++;
            end
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    int order[$];
    int issued;
    int launching;
    bit popped[WARPS];
    bit resolving;

    cycle++;
    resolving = 1'b0;
    order = {};
    ibuf.pop_valid = '0;
    ibuf.pop_warp = '0;
    redirect.valid = 1'b0;
    redirect.warp = '0;
    redirect.pc = '0;

    // A warp launched by the sequence at this edge restarts only at the next
    // clock, so it is left alone this cycle.
    launching = launch.valid ? int'(launch.warp) : -1;

    if (!rst_n) begin
      dbg_armed = 1'b0;
    end
    if (rst_n) begin
      // Debug PC of the warp selected last cycle, registered at the edge
      // in between, so it shows that warp's head as it was before the edge
      if (!dbg_manual && dbg_armed && (dbg.pc !== dbg_expected)) begin
        fail($sformatf("dbg.pc %h for warp %0d, expected %h", dbg.pc, dbg.sel_warp, dbg_expected));
      end
      dbg_armed = 1'b0;
      if (!dbg_manual) begin
        dbg.sel_warp = warp_t'($urandom_range(0, WARPS - 1));
        dbg_armed = (int'(dbg.sel_warp) != launching) && started[dbg.sel_warp]
          && ibuf.head_valid[dbg.sel_warp];
        dbg_expected = exp_pc[dbg.sel_warp];
      end

      if (u_dut.lookup_hit == '1) begin
        dual_fetch++;
      end
      if (u_dut.squash != '0) begin
        guess_squashes++;
      end
      if ((u_dut.drop_second != '0) || (u_dut.start_second != '0)) begin
        guess_pairs++;
      end
      if ((u_dut.lookup_hit != '0) && !ctx.icache_idle) begin
        hit_under_miss++;
      end

      foreach (popped[w]) begin
        popped[w] = 1'b0;
      end

      // Pops
      if (sched_on) begin
        for (int w = 0; w < WARPS; w++) begin
          if (ibuf.active[w] && ibuf.head_valid[w] && (w != launching)) begin
            order.push_back(w);
          end
        end
        order.shuffle();
        issued = 0;
        foreach (order[i]) begin
          if (issued < ISSUE_W && $urandom_range(0, 9) != 0) begin
            check_head(order[i]);
            ibuf.pop_valid[issued] = 1'b1;
            ibuf.pop_warp[issued] = warp_t'(order[i]);
            popped[order[i]] = 1'b1;
            issued++;
          end
        end
      end

      // Redirects: resolutions first, then queued ones, then loops, then random
      // ones and warps that run off the end of memory. A guess is kept when it
      // is the resolved PC and the buffer holds it alone.
      for (int w = 0; w < WARPS; w++) begin
        if (!redirect.valid && pending[w] && (cycle >= due[w]) && (w != launching)) begin
          bit kept;
          resolving = 1'b1;
          redirect.valid = 1'b1;
          redirect.warp = warp_t'(w);
          redirect.pc = resolve_pc(w);
          kept = (redirect.pc == guess_of[w]) && (u_dut.occupancy[w] == 2'd1);
          #1;
          if (u_dut.keep !== kept) begin
            fail($sformatf("warp %0d resolution to %h: keep %b, expected %b", w, redirect.pc,
                           u_dut.keep, kept));
          end
          if (kept && u_dut.guess_ctrl[w]) begin
            guess_chains++;
          end
          pending[w] = 1'b0;
          exp_pc[w] = redirect.pc;
          resolved_at[w] = cycle;
          resolved_kept[w] = kept;
          resolved_open[w] = 1'b1;
        end
      end

      if (!redirect.valid && (forced_q.size() != 0) && !popped[forced_q[0].warp]
          && !pending[forced_q[0].warp] && (forced_q[0].warp != launching)) begin
        forced_t forced;
        forced = forced_q.pop_front();
        redirect.valid = 1'b1;
        redirect.warp = warp_t'(forced.warp);
        redirect.pc = forced.pc;
        exp_pc[forced.warp] = forced.pc;
      end else if (loop_on) begin
        for (int w = 0; w < LOOP_WARPS; w++) begin
          if (!redirect.valid && !popped[w] && !pending[w] && ((exp_pc[w] < loop_base[w])
              || (exp_pc[w] >= loop_base[w] + LOOP_BYTES))) begin
            redirect.valid = 1'b1;
            redirect.warp = warp_t'(w);
            redirect.pc = loop_base[w];
            exp_pc[w] = loop_base[w];
          end
        end
      end else if (redirects_on) begin
        int w;
        bit off_end;
        bit chosen;
        w = $urandom_range(0, WARPS - 1);
        off_end = (exp_pc[w] > CODE_END - 256) && (exp_pc[w] < PROBE_BASE);
        chosen = ($urandom_range(0, 99) < redirect_percent) || off_end;
        if (!redirect.valid && chosen && started[w] && !popped[w] && !pending[w] && (w != launching)
            && !(w == 0 && probe_waiting)) begin
          redirect.valid = 1'b1;
          redirect.warp = warp_t'(w);
          redirect.pc = random_target();
          exp_pc[w] = redirect.pc;
          redirects++;
        end
      end

      // Only a resolution can find a held guess
      if (redirect.valid && !resolving) begin
        #1;
        if (u_dut.keep !== 1'b0) begin
          fail($sformatf("warp %0d redirect kept a guess without a resolution", redirect.warp));
        end
      end
    end
  end

  // Optional per-cycle trace of one warp (+trace_warp=N)
  int trace_warp = -1;

  always @(negedge clk) begin
    if (trace_warp >= 0 && rst_n) begin
      $display("%0d exp %h sel %0d dbgpc %h red %b %0d %h", cycle, exp_pc[trace_warp],
               dbg.sel_warp, dbg.pc, redirect.valid, redirect.warp, redirect.pc);
      $display(
          "%0d w%0d hv %b pc %h occ %0d inf %0d flush %b wait %b%b fpc %h | g %b%b hit %b | f2 %b%b w %0d %0d | d %b%b w %0d %0d pc %h %h pair %b%b",
          cycle, trace_warp, ibuf.head_valid[trace_warp], ibuf.head[trace_warp].pc,
          u_dut.occupancy[trace_warp], u_dut.inflight[trace_warp], u_dut.flush[trace_warp],
          u_dut.waiting[trace_warp], u_dut.waiting_any[trace_warp], u_dut.fetch_pc[trace_warp],
          u_dut.grant_valid[1], u_dut.grant_valid[0], u_dut.lookup_hit, u_dut.f2_valid[1],
          u_dut.f2_valid[0], u_dut.f2_warp[1], u_dut.f2_warp[0], u_dut.d_valid[1],
          u_dut.d_valid[0], u_dut.d_warp[1], u_dut.d_warp[0], u_dut.d_pc[1], u_dut.d_pc[0],
          u_dut.d_pair[1], u_dut.d_pair[0]);
      $display(
          "    gw %0d %0d pc %h %h wait %b any %b fill %b cnt %0d req %b beats %0d ww %0d done %b",
          u_dut.grant_warp[1], u_dut.grant_warp[0], u_dut.pick_pc[1], u_dut.pick_pc[0],
          u_dut.lookup_wait, u_dut.lookup_wait_any, u_dut.u_icache.fill_valid,
          u_dut.u_icache.fill_count, u_dut.u_icache.fill_requested, u_dut.u_icache.beats_seen,
          u_dut.u_icache.words_written, u_dut.fill_done);
    end
  end

  always @(negedge clk) begin
    if (cycle > TIMEOUT) begin
      fail("timeout");
    end
  end

  // Launch every warp, one a cycle
  task automatic launch_all(logic [31:0] first_pc);
    for (int w = 0; w < WARPS; w++) begin
      @(negedge clk);
      launch.valid = 1'b1;
      launch.warp = warp_t'(w);
      launch.pc = (w == 0 && first_pc != '0) ? first_pc : random_target();
      exp_pc[w] = launch.pc;
      started[w] = 1'b1;
      pending[w] = 1'b0;
      resolved_open[w] = 1'b0;
      ctx.warp_valid[w] = 1'b1;
    end
    @(negedge clk);
    launch.valid = 1'b0;
  endtask

  // Reset with rst_n low at exactly one rising edge, set and released just
  // after an edge so that the negedge models see it for a whole cycle. Warp 0
  // launches in the first cycle after it, then the others.
  int resets;
  int reset_fills;
  int reset_beats;
  int reset_resolutions;

  task automatic one_edge_reset();
    bit resolving;
    @(posedge clk);
    #1;
    resolving = 1'b0;
    for (int w = 0; w < WARPS; w++) begin
      resolving |= pending[w];
    end
    resets++;
    reset_fills += (fill_state != FILL_IDLE) ? 1 : 0;
    reset_beats += (fill_state == FILL_BEATS) ? 1 : 0;
    reset_resolutions += resolving ? 1 : 0;
    $display("reset at cycle %0d: fill %s, %0d fills in the table, resolution pending %0d",
             cycle + 1, fill_state.name(), u_dut.u_icache.fill_count, resolving);
    rst_n = 1'b0;
    sched_on = 1'b0;
    redirects_on = 1'b0;
    forced_q.delete();
    forget_warps();
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    if (!ctx.icache_idle || u_dut.u_icache.fill_count != '0) begin
      fail("fill table not empty after reset");
    end
    if (ibuf.head_valid != '0) begin
      fail("instruction buffer not empty after reset");
    end
    launch.valid = 1'b1;
    launch.warp = '0;
    launch.pc = CODE_BASE;
    exp_pc[0] = CODE_BASE;
    started[0] = 1'b1;
    ctx.warp_valid[0] = 1'b1;
    ibuf.active[0] = 1'b1;
    launch_all('0);
    sched_on = 1'b1;
    redirects_on = 1'b1;
  endtask

  // Wait for a fill in its latency, a fill in its beats or a pending
  // resolution, in turn, for a while at most
  task automatic wait_reset_moment(int kind);
    for (int i = 0; i < 2000; i++) begin
      bit resolving;
      resolving = 1'b0;
      for (int w = 0; w < WARPS; w++) begin
        resolving |= pending[w];
      end
      if ((kind == 0 && fill_state == FILL_LATENCY) || (kind == 1 && fill_state == FILL_BEATS)
          || (kind == 2 && resolving)) begin
        return;
      end
      @(negedge clk);
    end
  endtask

  task automatic wait_resolved();
    bit any;
    do begin
      @(negedge clk);
      any = 1'b0;
      for (int w = 0; w < WARPS; w++) begin
        any |= pending[w];
      end
    end while (any);
  endtask

  task automatic shuffle_active(int percent);
    for (int w = 0; w < WARPS; w++) begin
      ibuf.active[w] = ($urandom_range(0, 99) < percent);
    end
    if (probe_waiting) begin
      ibuf.active[0] = 1'b1;
    end
  endtask

  task automatic run(int cycles, int percent);
    for (int i = 0; i < cycles; i++) begin
      @(negedge clk);
      if (i % 200 == 0) begin
        shuffle_active(percent);
      end
    end
  endtask

  task automatic kernel_start_pulse();
    @(negedge clk);
    ctx.kernel_start = 1'b1;
    @(negedge clk);
    ctx.kernel_start = 1'b0;
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while (!ctx.icache_idle || guard < 20) begin
      @(negedge clk);
      guard++;
    end
  endtask

  task automatic forget_warps();
    for (int w = 0; w < WARPS; w++) begin
      started[w] = 1'b0;
      pending[w] = 1'b0;
      resolved_open[w] = 1'b0;
    end
    ctx.warp_valid = '0;
  endtask

  task automatic check_drained_pcs();
    dbg_manual = 1'b1;
    for (int w = 0; w < WARPS; w++) begin
      @(negedge clk);
      dbg.sel_warp = warp_t'(w);
      @(negedge clk);
      if (started[w] && dbg.pc !== exp_pc[w]) begin
        fail($sformatf("halted warp %0d dbg.pc %h, expected %h", w, dbg.pc, exp_pc[w]));
      end
    end
    dbg_manual = 1'b0;
  endtask

  initial begin
    int seed;
    int fd;

    void'($value$plusargs("trace_warp=%d", trace_warp));
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    table_get(table_q);

    fd = $fopen("prog.len", "r");
    if (fd == 0) begin
      $fatal(1, "prog.len missing, the prepare step did not run");
    end
    void'($fscanf(fd, "%d", prog_len));
    $fclose(fd);
    $readmemh("prog.hex", prog, 0, prog_len - 1);
    generation = 0;
    build_memory(0);

    rst_n = 1'b0;
    ctx.kparam = '0;
    ctx.kparam.nx = 6'd32;
    ctx.kparam.nf = 6'd32;
    ctx.kernel_start = 1'b0;
    ctx.kernel_active = 1'b0;
    ctx.warp_valid = '0;
    ctx.halt_req = 1'b0;
    launch.valid = 1'b0;
    launch.warp = '0;
    launch.pc = '0;
    launch.mask = '1;
    launch.cta = '0;
    ibuf.active = '0;
    dbg.sel_warp = '0;
    ready_percent = 70;
    redirect_percent = 3;
    sched_on = 1'b0;
    redirects_on = 1'b0;
    slow_next = 1'b0;
    probe_accepted = 1'b0;
    loop_on = 1'b0;
    beat_percent = 75;
    dbg_manual = 1'b0;
    probe_waiting = 1'b0;
    drop_latency_min = TIMEOUT;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Full allocation, every warp, random active sets
    kernel_start_pulse();
    launch_all('0);
    sched_on = 1'b1;
    redirects_on = 1'b1;
    run(12000, 60);
    $display("phase full: %0d checked, %0d fills, %0d redirects", checked, fill_accepts, redirects);

    // Halt drains, then every warp's debug PC is its next instruction
    ctx.halt_req = 1'b1;
    sched_on = 1'b0;
    redirects_on = 1'b0;
    wait_resolved();
    repeat (8) @(negedge clk);
    wait_idle();
    check_drained_pcs();
    ctx.halt_req = 1'b0;
    sched_on = 1'b1;
    redirects_on = 1'b1;
    run(1000, 50);

    // Kernel start while the probe line is in flight: the old line must not install
    sched_on = 1'b0;
    redirects_on = 1'b0;
    ibuf.active = '0;
    wait_idle();
    slow_next = 1'b1;
    forced_q.push_back('{warp: 0, pc: PROBE_BASE});
    @(negedge clk);
    @(negedge clk);
    ibuf.active[0] = 1'b1;
    while (!probe_accepted) begin
      @(negedge clk);
    end
    ibuf.active = '0;
    repeat (3) @(negedge clk);
    if (ctx.icache_idle) begin
      fail("icache_idle high with the probe line outstanding");
    end
    forget_warps();
    generation = 1;
    build_memory(1);
    ctx.kparam.nx = 6'd20;
    ctx.kparam.nf = 6'd12;
    kernel_start_pulse();
    probe_waiting = 1'b1;
    launch_all(PROBE_BASE);
    shuffle_active(60);
    ibuf.active[0] = 1'b1;
    sched_on = 1'b1;
    redirects_on = 1'b1;
    run(6000, 60);
    if (probe_pops == 0) begin
      fail("probe line never reached the head after kernel start");
    end
    $display("phase restart: %0d checked, %0d probe pops", checked, probe_pops);

    // Small allocation
    sched_on = 1'b0;
    redirects_on = 1'b0;
    ibuf.active = '0;
    wait_idle();
    forget_warps();
    generation = 2;
    build_memory(2);
    ctx.kparam.nx = 6'd8;
    ctx.kparam.nf = 6'd4;
    kernel_start_pulse();
    launch_all('0);
    sched_on = 1'b1;
    redirects_on = 1'b1;
    run(6000, 70);

    // Reset in mid-traffic, launch in the first cycle after it
    @(negedge clk);
    rst_n = 1'b0;
    sched_on = 1'b0;
    redirects_on = 1'b0;
    forget_warps();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    ctx.kparam.nx = 6'd32;
    ctx.kparam.nf = 6'd32;
    generation = 3;
    build_memory(0);
    launch.valid = 1'b1;
    launch.warp = '0;
    launch.pc = CODE_BASE;
    exp_pc[0] = CODE_BASE;
    started[0] = 1'b1;
    ctx.warp_valid[0] = 1'b1;
    ibuf.active[0] = 1'b1;
    launch_all('0);
    sched_on = 1'b1;
    redirects_on = 1'b1;
    run(6000, 80);

    // One-edge resets at varied points of the traffic
    resets = 0;
    reset_fills = 0;
    reset_beats = 0;
    reset_resolutions = 0;
    for (int i = 0; i < 9; i++) begin
      run($urandom_range(30, 600), 80);
      wait_reset_moment(i % 3);
      one_edge_reset();
    end
    run(6000, 80);
    $display(
        "phase one-edge resets: %0d resets, %0d with a fill outstanding (%0d in its beats), %0d with a resolution pending",
        resets, reset_fills, reset_beats, reset_resolutions);
    if (reset_fills == 0 || reset_beats == 0 || reset_resolutions == 0) begin
      fail("a one-edge reset case was never reached");
    end

    // Evict lines while other warps fetch from them: four warps loop in four
    // lines of one set and a fifth walks through the set's other lines
    redirects_on = 1'b0;
    ibuf.active  = '0;
    for (int w = 0; w < LOOP_WARPS; w++) begin
      loop_base[w]   = CODE_BASE + 32'(SET_STRIDE * (2 + w) + LINE_BYTES * EVICT_SET);
      ibuf.active[w] = 1'b1;
      loop_pops[w]   = pops[w];
    end
    ibuf.active[LOOP_WARPS] = 1'b1;
    loop_on = 1'b1;
    beat_percent = 30;
    for (int round = 0; round < 60; round++) begin
      forced_q.push_back('{warp: LOOP_WARPS,
                         pc: CODE_BASE + 32'(SET_STRIDE * (6 + round % 9) + LINE_BYTES * EVICT_SET)
                         });
      repeat (50) @(negedge clk);
    end
    loop_on = 1'b0;
    beat_percent = 75;
    // Each loop holds several control instructions that wait for resolution
    for (int w = 0; w < LOOP_WARPS; w++) begin
      if (pops[w] - loop_pops[w] < LOOP_MIN_POPS) begin
        fail($sformatf("looping warp %0d popped only %0d", w, pops[w] - loop_pops[w]));
      end
    end
    $display("phase evict: %0d checked", checked);
    sched_on = 1'b0;
    wait_idle();

    // Coverage
    $display("checked %0d, fills %0d, redirects %0d, dual fetch %0d, hits under miss %0d", checked,
             fill_accepts, redirects, dual_fetch, hit_under_miss);
    for (int i = 0; i < WHY_COUNT; i++) begin
      $display("  %-14s %0d", why_e'(i), why_seen[i]);
      if (why_seen[i] == 0) begin
        fail($sformatf("illegal class %s never checked", why_e'(i)));
      end
    end
    for (int op = 0; op <= ALU_NOP; op++) begin
      if (!op_seen[UNIT_ALU][op]) fail($sformatf("ALU op %0d never checked", op));
    end
    for (int op = 0; op <= FPU_CSRRC; op++) begin
      if (!op_seen[UNIT_FPU][op]) fail($sformatf("FPU op %0d never checked", op));
    end
    for (int op = 0; op <= DIV_FSQRT; op++) begin
      if (!op_seen[UNIT_DIV][op]) fail($sformatf("DIV op %0d never checked", op));
    end
    for (int op = 0; op <= LSU_FENCE; op++) begin
      if (!op_seen[UNIT_LSU][op]) fail($sformatf("LSU op %0d never checked", op));
    end
    $display("resolve to head: %0d kept guesses at %0d cycle, %0d dropped at %0d cycles min (%0d of them), %0.2f mean",
             keep_count, keep_latency_max, drop_count, drop_latency_min, drop_at_min,
             real'(drop_latency_sum) / real'(drop_count));
    $display("guess cases: %0d squashes, %0d pairs, %0d chained", guess_squashes, guess_pairs,
             guess_chains);
    if (guess_squashes == 0 || guess_pairs == 0 || guess_chains == 0) begin
      fail("a guess case was never reached");
    end
    if (keep_count < 100 || keep_latency_max != 1) begin
      fail("too few kept guesses, or one missed the next cycle");
    end
    if (drop_count < 100 || drop_latency_min != DROP_LATENCY) begin
      fail($sformatf("dropped guesses: %0d, shortest refill %0d cycles, expected %0d", drop_count,
                     drop_latency_min, DROP_LATENCY));
    end
    if (dual_fetch == 0) begin
      fail("no cycle fetched for two warps");
    end
    if (hit_under_miss == 0) begin
      fail("no hit while a fill was outstanding");
    end
    for (int w = 0; w < WARPS; w++) begin
      if (pops[w] < 50) begin
        fail($sformatf("warp %0d popped only %0d instructions", w, pops[w]));
      end
    end
    $display("PASS tb_fetch (%0d instructions checked)", checked);
    $finish;
  end

endmodule
