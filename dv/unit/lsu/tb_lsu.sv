// Load-store unit testbench: streams of warp memory instructions against a reference model
module tb_lsu;
  import aby_pkg::*;
  import aby_lsu_pkg::*;

  localparam logic [31:0] GLOBAL_BASE = 32'h2000_0000;
  localparam logic [31:0] GLOBAL_LIMIT = 32'h2010_0000;
  localparam int unsigned SMEM_SIZE = 4096;
  localparam int unsigned TB_WARPS = 8;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  aby_ctx_if ctx ();
  aby_exec_if exec ();
  aby_wb_if wb ();

  // The testbench stands in for write-back, which hands a long-latency
  // completion back with its warp when done reports it, here the cycle after
  // the handshake
  always @(posedge clk) begin
    wb.retire_long <= rst_n && wb.valid && wb.ready && wb.last && wb.long_done;
    wb.retire_warp <= wb.warp;
  end

  aby_mrfwr_if mrfwr ();
  aby_dmem_if dmem ();
  aby_lsu_sched_if sched ();
  aby_fault_if fault ();
  aby_count_if count ();

  aby_lsu dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctx  (ctx.unit),
      .exec (exec.unit),
      .wb   (wb.unit),
      .mrfwr(mrfwr.src),
      .dmem (dmem.lsu),
      .sched(sched.lsu),
      .fault(fault.src),
      .count(count.lsu)
  );

  int unsigned errors;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // Warps 0 to 3 belong to CTA slot 1 and warps 4 to 7 to CTA slot 2
  function automatic int unsigned cta_of(int unsigned warp);
    return (warp < 4) ? 1 : 2;
  endfunction

  function automatic int unsigned cta_base(int unsigned cta);
    return cta * SMEM_SIZE;
  endfunction

  // Reference memory: shared bytes by physical address, global words
  logic [7:0] ref_smem[SMEM_BYTES];
  word_t ref_glob[int unsigned];
  word_t l1_glob[int unsigned];

  function automatic word_t initial_word(int unsigned addr);
    return (addr * 32'h0101_0F1B) ^ 32'hA5A5_3C3C;
  endfunction

  function automatic word_t glob_read(ref word_t mem[int unsigned], input int unsigned addr);
    return mem.exists(addr) ? mem[addr] : initial_word(addr);
  endfunction

  function automatic word_t ref_load(int unsigned cta, int unsigned addr);
    int unsigned a;
    if (addr < 32'h0001_0000) begin
      a = cta_base(cta) + (addr & ~3);
      return {ref_smem[a+3], ref_smem[a+2], ref_smem[a+1], ref_smem[a]};
    end
    return glob_read(ref_glob, addr & ~3);
  endfunction

  function automatic void ref_store(int unsigned cta, int unsigned addr, word_t w);
    int unsigned a;
    if (addr < 32'h0001_0000) begin
      a = cta_base(cta) + (addr & ~3);
      {ref_smem[a+3], ref_smem[a+2], ref_smem[a+1], ref_smem[a]} = w;
    end else begin
      ref_glob[addr&~3] = w;
    end
  endfunction

  function automatic word_t amo(lsu_op_e op, word_t old, word_t a, word_t b);
    case (op)
      LSU_AMOSWAP: return a;
      LSU_AMOADD: return old + a;
      LSU_AMOXOR: return old ^ a;
      LSU_AMOAND: return old & a;
      LSU_AMOOR: return old | a;
      LSU_AMOMIN: return ($signed(old) < $signed(a)) ? old : a;
      LSU_AMOMAX: return ($signed(old) > $signed(a)) ? old : a;
      LSU_AMOMINU: return (old < a) ? old : a;
      LSU_AMOMAXU: return (old > a) ? old : a;
      LSU_AMOCAS: return (old == a) ? b : old;
      default: return old;
    endcase
  endfunction

  function automatic int unsigned op_size(lsu_op_e op);
    case (op)
      LSU_LB, LSU_LBU, LSU_SB: return 1;
      LSU_LH, LSU_LHU, LSU_SH: return 2;
      default: return 4;
    endcase
  endfunction

  function automatic bit op_is_load(lsu_op_e op);
    return op inside {LSU_LB, LSU_LH, LSU_LW, LSU_LBU, LSU_LHU};
  endfunction

  function automatic bit op_is_store(lsu_op_e op);
    return op inside {LSU_SB, LSU_SH, LSU_SW};
  endfunction

  function automatic bit op_is_amo(lsu_op_e op);
    return !op_is_load(op) && !op_is_store(op) && op != LSU_FENCE;
  endfunction

  // ---------------------------------------------------------------------
  // Instruction records
  // ---------------------------------------------------------------------
  typedef struct {
    lsu_op_e op;
    int unsigned warp;
    int unsigned seq;
    mask_t mask;
    warp_data_t base;
    logic [31:0] imm;
    warp_data_t b;
    warp_data_t c;
    longint unsigned accept_cycle;
    bit checked;
    bit fault;
    fault_e cause;
    int unsigned lane;
    bit dropped;
    bit is_long;
    bit killed;
    bit has_shared;
    bit has_global;
    warp_data_t want;
    mask_t want_mask;
    warp_data_t got;
    mask_t got_mask;
    int unsigned completions;
    int unsigned order;
    bit fence_answered;
    bit no_rd;
    bit bus_err;
    bit one_line_err;
    logic [LINE_ADDR_W-1:0] err_line;
    bit via_wb;
    bit via_mrf;
    int unsigned mrf_registers;
    bit resp_while_held;
  } rec_t;

  rec_t recs[int unsigned];
  int unsigned accepted[$];
  int unsigned to_send[$];
  int unsigned warp_seq[TB_WARPS];
  int unsigned q_order;

  function automatic int unsigned key_of(int unsigned warp, int unsigned seq);
    return warp * 256 + seq;
  endfunction

  function automatic word_t addr_of(int unsigned key, int unsigned l);
    return recs[key].base[l] + (op_is_amo(recs[key].op) ? 0 : recs[key].imm);
  endfunction

  // ---------------------------------------------------------------------
  // Driver: instructions back to back, beats in order
  // ---------------------------------------------------------------------
  bit driving;
  int unsigned drive_key;
  int unsigned drive_beat;
  bit hold_issue;
  longint unsigned first_accept;
  longint unsigned last_accept;
  int unsigned accepts;

  issue_t drive_inst;

  always @(posedge clk) begin
    if (!rst_n) begin
      driving = 0;
      exec.valid <= 1'b0;
    end else begin
      if (exec.valid && exec.ready) begin
        if (drive_beat == BEATS - 1) begin
          recs[drive_key].accept_cycle = cycle;
          accepted.push_back(drive_key);
          if (accepts == 0) first_accept = cycle;
          last_accept = cycle;
          accepts++;
          driving = 0;
        end else begin
          drive_beat++;
        end
      end
      if (!driving && to_send.size() != 0 && !hold_issue) begin
        rec_t r;
        drive_key = to_send.pop_front();
        drive_beat = 0;
        driving = 1;
        r = recs[drive_key];
        drive_inst = '0;
        drive_inst.uop.unit = UNIT_LSU;
        drive_inst.uop.op = 6'(r.op);
        drive_inst.uop.imm = r.imm;
        drive_inst.uop.rd = r.no_rd ? 6'd0 : 6'(8 + r.seq % 16);
        drive_inst.uop.rd_en = !op_is_store(r.op) && (r.op != LSU_FENCE) && !r.no_rd;
        drive_inst.uop.pc = 32'h0000_1000 + 32'(r.seq) * 4;
        drive_inst.uop.is_mem = 1'b1;
        drive_inst.warp = warp_t'(r.warp);
        drive_inst.seq = seq_t'(r.seq);
        drive_inst.mask = r.mask;
      end
      exec.valid <= driving;
      if (driving) begin
        rec_t r;
        r = recs[drive_key];
        exec.inst <= drive_inst;
        exec.beat <= beat_t'(drive_beat);
        exec.a <= r.base[drive_beat*LANES+:LANES];
        exec.b <= r.b[drive_beat*LANES+:LANES];
        exec.c <= r.c[drive_beat*LANES+:LANES];
      end
    end
  end

  // Queue one instruction; fields not given are random
  int unsigned new_key;

  task automatic add(lsu_op_e op, int unsigned warp, mask_t mask, warp_data_t base);
    rec_t r;
    r = '{op: op, cause: FAULT_NONE, default: '0};
    r.warp = warp;
    r.seq = warp_seq[warp] % 256;
    warp_seq[warp]++;
    r.mask = mask;
    r.base = base;
    r.imm = 0;
    for (int l = 0; l < THREADS; l++) begin
      r.b[l] = $urandom();
      r.c[l] = $urandom();
    end
    new_key = key_of(warp, r.seq);
    if (recs.exists(new_key)) fail($sformatf("warp %0d seq %0d reused while in flight", warp, r.seq));
    recs[new_key] = r;
    to_send.push_back(new_key);
  endtask

  // ---------------------------------------------------------------------
  // Model at Q: checks, drops, memory, expected requests and replays
  // ---------------------------------------------------------------------
  typedef struct {
    dmem_kind_e kind;
    int unsigned warp;
    logic [LINE_ADDR_W-1:0] line;
    mask_t mask;
    int unsigned key;
  } exp_req_t;

  exp_req_t exp_reqs[$];
  int unsigned exp_replays;
  bit cta_faulted[CTAS];
  longint unsigned q_cycle;

  // Passes of a shared access by the bank rule, written apart from the design's planner
  function automatic int unsigned passes(int unsigned key, mask_t lanes);
    mask_t pending;
    int unsigned n;
    int unsigned word[THREADS];
    for (int l = 0; l < THREADS; l++) word[l] = (cta_base(cta_of(recs[key].warp)) + addr_of(key, l)) / 4;
    pending = lanes;
    n = 0;
    while (pending != '0) begin
      int leader_word[SMEM_BANKS];
      mask_t served;
      foreach (leader_word[b]) leader_word[b] = -1;
      served = '0;
      for (int l = 0; l < THREADS; l++) begin
        if (pending[l] && leader_word[word[l]%SMEM_BANKS] < 0) begin
          leader_word[word[l]%SMEM_BANKS] = word[l];
          served[l] = 1'b1;
        end
      end
      if (!op_is_amo(recs[key].op)) begin
        for (int l = 0; l < THREADS; l++) begin
          if (pending[l] && leader_word[word[l]%SMEM_BANKS] == int'(word[l])) served[l] = 1'b1;
        end
      end
      pending &= ~served;
      n++;
    end
    return n;
  endfunction

  task automatic model_q(int unsigned key);
    rec_t r;
    mask_t shared;
    mask_t global_lanes;
    mask_t bad;
    mask_t misaligned;
    int unsigned cta;
    r = recs[key];
    cta = cta_of(r.warp);
    shared = '0;
    global_lanes = '0;
    bad = '0;
    misaligned = '0;
    if (r.op != LSU_FENCE) begin
      for (int l = 0; l < THREADS; l++) begin
        word_t a;
        if (!r.mask[l]) continue;
        a = addr_of(key, l);
        if (a % op_size(r.op) != 0) misaligned[l] = 1'b1;
        if (a < 32'h0001_0000) begin
          shared[l] = 1'b1;
          if (a >= SMEM_SIZE) bad[l] = 1'b1;
        end else begin
          global_lanes[l] = 1'b1;
          if (a < GLOBAL_BASE || a >= GLOBAL_LIMIT) bad[l] = 1'b1;
        end
      end
    end
    r.fault = (bad | misaligned) != '0;
    if (r.fault) begin
      for (int l = THREADS - 1; l >= 0; l--) begin
        if (bad[l] || misaligned[l]) begin
          r.lane = l;
          r.cause = misaligned[l] ? FAULT_MISALIGNED : FAULT_WINDOW;
        end
      end
    end
    r.dropped = !r.fault && (ctx.warp_killed[r.warp] || cta_faulted[cta]);
    r.killed = r.dropped;
    r.has_shared = shared != '0;
    r.has_global = global_lanes != '0;
    r.is_long = r.fault || r.op == LSU_FENCE || op_is_store(r.op) || global_lanes != '0 || shared == '0;
    r.checked = 1;
    r.order = q_order++;
    r.want_mask = '0;

    if (!r.fault && !r.dropped) begin
      // Memory effects in lane order
      for (int l = 0; l < THREADS; l++) begin
        word_t a;
        word_t w;
        if (!r.mask[l] || r.op == LSU_FENCE) continue;
        a = addr_of(key, l);
        w = ref_load(cta, a);
        if (op_is_load(r.op)) begin
          logic [7:0] byte_value;
          logic [15:0] half_value;
          byte_value = w[(a%4)*8+:8];
          half_value = w[((a%4)/2)*16+:16];
          case (r.op)
            LSU_LB: r.want[l] = {{24{byte_value[7]}}, byte_value};
            LSU_LBU: r.want[l] = {24'd0, byte_value};
            LSU_LH: r.want[l] = {{16{half_value[15]}}, half_value};
            LSU_LHU: r.want[l] = {16'd0, half_value};
            default: r.want[l] = w;
          endcase
          r.want_mask[l] = !r.no_rd;
        end else if (op_is_store(r.op)) begin
          case (r.op)
            LSU_SB: w[(a%4)*8+:8] = r.b[l][7:0];
            LSU_SH: w[((a%4)/2)*16+:16] = r.b[l][15:0];
            default: w = r.b[l];
          endcase
          ref_store(cta, a, w);
        end else begin
          r.want[l] = w;
          r.want_mask[l] = 1'b1;
          ref_store(cta, a, amo(r.op, w, (r.op == LSU_AMOCAS) ? r.c[l] : r.b[l], r.b[l]));
        end
      end

      // Line requests, lowest remaining lane first
      if (r.op == LSU_FENCE) begin
        exp_reqs.push_back('{DMEM_FENCE, r.warp, '0, '0, key});
      end else begin
        mask_t left;
        left = global_lanes;
        while (left != '0) begin
          int lowest;
          exp_req_t e;
          lowest = -1;
          for (int l = 0; l < THREADS; l++) if (left[l] && lowest < 0) lowest = l;
          e.kind = op_is_load(r.op) ? DMEM_LOAD : op_is_store(r.op) ? DMEM_STORE : DMEM_ATOMIC;
          e.warp = r.warp;
          e.line = LINE_ADDR_W'(addr_of(key, lowest) >> LINE_OFF_W);
          e.mask = '0;
          e.key = key;
          for (int l = 0; l < THREADS; l++) begin
            if (left[l] && LINE_ADDR_W'(addr_of(key, l) >> LINE_OFF_W) == e.line) e.mask[l] = 1'b1;
          end
          left &= ~e.mask;
          exp_reqs.push_back(e);
        end
      end

      if (shared != '0) exp_replays += passes(key, shared) - 1;
    end
    recs[key] = r;
  endtask

  // ---------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------
  int unsigned completions;
  int unsigned replay_count;
  int unsigned mrf_writes;
  int unsigned mrf_registers;
  int unsigned wb_data_beats;
  beat_t mrf_due_beat;
  int unsigned mrf_open_key;
  longint unsigned first_done;
  longint unsigned last_done;
  int unsigned done_count;
  bit check_fault_seen;
  bit long_due;

  typedef struct {
    int unsigned warp;
    logic [31:0] pc;
    int unsigned lane;
  } bus_fault_t;

  bus_fault_t bus_due[$];
  int unsigned bus_lanes[$];
  int unsigned single_errors;
  int unsigned bus_waits;
  warp_t long_due_warp;

  always @(posedge clk) begin
    if (!rst_n) begin
      replay_count = 0;
      mrf_due_beat = '0;
      long_due = 0;
    end else begin
      // Completion kind, reported from a flop in the cycle after the completion
      if (sched.done_long != long_due) begin
        fail($sformatf("done_long %0d where the last cycle's completion gives %0d", sched.done_long, long_due));
      end else if (long_due && sched.done_long_warp != long_due_warp) begin
        fail($sformatf("done_long of warp %0d, expected warp %0d", sched.done_long_warp, long_due_warp));
      end
      long_due = 0;

      // Check of the instruction at Q
      check_fault_seen = 0;
      if (sched.check_valid) begin
        if (accepted.size() == 0) begin
          fail("check without an accepted instruction");
        end else begin
          int unsigned key;
          key = accepted.pop_front();
          if (cycle - recs[key].accept_cycle != LSU_CHECK_LATENCY) begin
            fail($sformatf("check %0d cycles after acceptance, expected %0d", cycle - recs[key].accept_cycle,
                           LSU_CHECK_LATENCY));
          end
          if (int'(sched.check_warp) != int'(recs[key].warp)) fail("check of the wrong warp");
          model_q(key);
          if (sched.check_fault != recs[key].fault) begin
            fail($sformatf("warp %0d seq %0d check fault %0d, expected %0d", recs[key].warp, recs[key].seq,
                           sched.check_fault, recs[key].fault));
          end
          if (sched.check_long != recs[key].is_long) fail("check_long differs from the instruction's kind");
          if (recs[key].fault) begin
            if (!(fault.valid && fault.cause == recs[key].cause && int'(fault.lane) == int'(recs[key].lane)
                  && int'(fault.warp) == int'(recs[key].warp))) begin
              fail($sformatf("fault %0d cause %s lane %0d, expected %s lane %0d", fault.valid, fault.cause.name(),
                             fault.lane, recs[key].cause.name(), recs[key].lane));
            end
            check_fault_seen = 1;
          end
        end
      end
      if (fault.valid && fault.cause != FAULT_BUS && !check_fault_seen) fail("fault without a faulting check");

      // Bus errors in response order, each with the lowest thread of its line
      if (dut.bus_fault_pending && fault.valid && fault.cause != FAULT_BUS && dmem.resp_valid && dmem.resp_err) begin
        bus_waits++;
      end
      if (fault.valid && fault.cause == FAULT_BUS) begin
        if (bus_due.size() == 0) begin
          fail("bus error without a failing response");
        end else begin
          bus_fault_t e;
          e = bus_due.pop_front();
          if (!fault.warp_valid || int'(fault.warp) != int'(e.warp) || fault.pc != e.pc
              || int'(fault.lane) != int'(e.lane)) begin
            fail($sformatf("bus error of warp %0d pc %h lane %0d, expected warp %0d pc %h lane %0d", fault.warp,
                           fault.pc, fault.lane, e.warp, e.pc, e.lane));
          end
          bus_lanes.push_back(int'(fault.lane));
        end
      end

      // The spec's local kill: a CTA counts as killed from the cycle after its fault until kill_valid
      for (int c = 0; c < CTAS; c++) begin
        if (ctx.kill_valid && int'(ctx.kill_cta) == c) begin
          cta_faulted[c] = 0;
        end else if (check_fault_seen && !ctx.warp_killed[fault.warp] && cta_of(fault.warp) == c) begin
          cta_faulted[c] = 1;
        end
      end

      // Lives cut by a kill
      foreach (recs[k]) begin
        if (ctx.warp_killed[recs[k].warp] && recs[k].completions == 0) recs[k].killed = 1;
      end

      // Write-back
      if (wb.valid && wb.ready) begin
        int unsigned key;
        key = key_of(wb.warp, wb.seq);
        if (!recs.exists(key) || !recs[key].checked) begin
          fail($sformatf("write-back of unknown warp %0d seq %0d", wb.warp, wb.seq));
        end else begin
          if (wb.global_load && !(op_is_load(recs[key].op) && recs[key].has_global && !recs[key].has_shared)) begin
            fail($sformatf("warp %0d seq %0d marked as global-load data", wb.warp, wb.seq));
          end
          if (wb.wr_en) begin
            wb_data_beats++;
            if (recs[key].has_global) recs[key].via_wb = 1;
            if (!wb.rd_en) fail("write-back of data without a destination");
            if (ctx.warp_killed[wb.warp]) fail("write-back of a killed warp");
            for (int l = 0; l < LANES; l++) begin
              int t;
              t = int'(wb.beat) * LANES + l;
              if (wb.mask[t]) begin
                if (recs[key].got_mask[t]) fail("lane written twice");
                recs[key].got[t] = wb.data[l];
                recs[key].got_mask[t] = 1'b1;
              end
            end
          end
          if (wb.last) begin
            if (!recs[key].killed && !ctx.warp_killed[wb.warp] && recs[key].got_mask != recs[key].want_mask) begin
              fail($sformatf("warp %0d seq %0d completed before its data (lanes %h of %h)", wb.warp, wb.seq,
                             recs[key].got_mask, recs[key].want_mask));
            end
            recs[key].completions++;
            completions++;
            if (done_count == 0) first_done = cycle;
            last_done = cycle;
            done_count++;
            long_due = recs[key].is_long;
            long_due_warp = wb.warp;
            if (recs[key].op == LSU_FENCE) fence_done(key);
          end
        end
      end

      // MRF writes of global and mixed loads. The MRF counts a register write at its
      // beat-0 row, so every write sends each beat in order, from beat 0 and empty
      // beats included, and only a kill may cut one short.
      if (mrf_due_beat != '0 && ctx.warp_killed[recs[mrf_open_key].warp]) mrf_due_beat = '0;
      if (mrfwr.valid && mrfwr.ready) begin
        int unsigned key;
        mrf_writes++;
        key = key_of(mrfwr.warp, mrfwr.seq);
        if (mrfwr.beat != mrf_due_beat || (mrf_due_beat != '0 && key != mrf_open_key)) begin
          fail($sformatf("MRF write of warp %0d seq %0d beat %0d where beat %0d was due", mrfwr.warp, mrfwr.seq,
                         mrfwr.beat, mrf_due_beat));
        end
        if (mrfwr.beat == '0) begin
          mrf_registers++;
          if (recs.exists(key)) recs[key].mrf_registers++;
        end
        mrf_open_key = key;
        mrf_due_beat = (int'(mrfwr.beat) == BEATS - 1) ? '0 : mrfwr.beat + 1'b1;
        if (ctx.warp_killed[mrfwr.warp]) fail("MRF write of a killed warp");
        if (mrfwr.cause != MRFWR_LOAD) fail("MRF write without the load cause");
        if (!recs.exists(key)) begin
          fail("MRF write of an unknown instruction");
        end else begin
          recs[key].via_mrf = 1;
          for (int l = 0; l < LANES; l++) begin
            int t;
            t = int'(mrfwr.beat) * LANES + l;
            if (mrfwr.mask[l]) begin
              if (recs[key].got_mask[t]) fail("lane written twice");
              recs[key].got[t] = mrfwr.data[l];
              recs[key].got_mask[t] = 1'b1;
            end
          end
        end
      end

      if (count.smem_replay) replay_count++;
    end
  end

  // A FENCE completes after every older shared access of its warp and after its fence response
  task automatic fence_done(int unsigned key);
    if (!recs[key].fence_answered && !recs[key].fault && !recs[key].dropped) fail("FENCE completed before the L1 answered it");
    foreach (recs[k]) begin
      if (recs[k].warp == recs[key].warp && recs[k].checked && recs[k].order < recs[key].order
          && recs[k].has_shared && !recs[k].has_global && !recs[k].fault && !recs[k].dropped
          && recs[k].completions == 0) begin
        fail($sformatf("FENCE of warp %0d completed before its older shared access seq %0d", recs[k].warp, recs[k].seq));
      end
    end
  endtask

  // Write-back handshake: an offered beat stays unchanged until it is taken
  typedef struct packed {
    warp_t warp;
    seq_t seq;
    logic [31:0] pc;
    mask_t mask;
    reg_t rd;
    logic rd_en;
    beat_t beat;
    logic last;
  } wb_offer_t;

  bit wb_waiting;
  wb_offer_t wb_offered;
  wb_offer_t wb_now;

  always_comb begin
    wb_now = '{
        warp: wb.warp,
        seq: wb.seq,
        pc: wb.pc,
        mask: wb.mask,
        rd: wb.rd,
        rd_en: wb.rd_en,
        beat: wb.beat,
        last: wb.last
    };
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      wb_waiting <= 1'b0;
    end else begin
      if (wb_waiting && (!wb.valid || wb_now != wb_offered)) fail("write-back changed before ready");
      wb_waiting <= wb.valid && !wb.ready;
      wb_offered <= wb_now;
    end
  end

  // ---------------------------------------------------------------------
  // L1 model: a flat memory that takes requests in order and answers after a delay
  // ---------------------------------------------------------------------
  typedef struct {
    logic [DMEM_TAG_W-1:0] tag;
    mask_t mask;
    warp_data_t data;
    longint unsigned due;
    int unsigned key;
    bit fence;
    bit err;
    int unsigned lane;
  } resp_t;

  resp_t responses[$];
  int unsigned resp_key;
  int unsigned resp_lane;
  int unsigned draining_responses;
  int unsigned requests;
  int unsigned resp_delay;
  int unsigned resp_min_delay;
  bit dmem_stall;
  bit resp_hold;
  bit resp_eager;
  bit wb_stall;
  bit wb_always;

  // Like the L1's intake, the model takes nothing while rst_n is low
  logic model_ready;

  assign dmem.req_ready = rst_n && model_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_ready <= 1'b0;
      dmem.resp_valid <= 1'b0;
      dmem.miss_valid <= 1'b0;
      responses.delete();
    end else begin
      dmem.miss_valid <= 1'b0;
      if (dmem.req_valid && dmem.req_ready) begin
        resp_t r;
        exp_req_t e;
        requests++;
        if (exp_reqs.size() == 0) begin
          fail("line request without an expected one");
          e = '{DMEM_LOAD, 0, '0, '0, 0};
        end else begin
          e = exp_reqs.pop_front();
          if (dmem.req_kind != e.kind || int'(dmem.req_warp) != int'(e.warp) || dmem.req_line != e.line
              || dmem.req_mask != e.mask) begin
            fail($sformatf("request kind %s warp %0d line %h mask %h, expected %s warp %0d line %h mask %h",
                           dmem.req_kind.name(), dmem.req_warp, dmem.req_line, dmem.req_mask, e.kind.name(), e.warp,
                           e.line, e.mask));
          end
        end
        r.tag = dmem.req_tag;
        r.mask = dmem.req_mask;
        r.key = e.key;
        r.fence = dmem.req_kind == DMEM_FENCE;
        r.err = recs.exists(e.key)
            && (recs[e.key].bus_err || (recs[e.key].one_line_err && e.line == recs[e.key].err_line));
        r.lane = 0;
        for (int l = THREADS - 1; l >= 0; l--) if (e.mask[l]) r.lane = l;
        r.due = cycle + resp_min_delay + $urandom_range(resp_delay);
        for (int l = 0; l < THREADS; l++) begin
          int unsigned a;
          a = {dmem.req_line, dmem.req_offset[l][LINE_OFF_W-1:2], 2'b00};
          if (!dmem.req_mask[l]) continue;
          case (dmem.req_kind)
            DMEM_LOAD: r.data[l] = glob_read(l1_glob, a);
            DMEM_STORE: begin
              word_t v;
              v = glob_read(l1_glob, a);
              case (dmem.req_op)
                LSU_SB: v[dmem.req_offset[l][1:0]*8+:8] = dmem.req_data[l][7:0];
                LSU_SH: v[dmem.req_offset[l][1]*16+:16] = dmem.req_data[l][15:0];
                default: v = dmem.req_data[l];
              endcase
              l1_glob[a] = v;
            end
            default: begin
              r.data[l] = glob_read(l1_glob, a);
              l1_glob[a] = amo(dmem.req_op, r.data[l], dmem.req_data[l], dmem.req_data2[l]);
            end
          endcase
        end
        if (dmem.req_kind != DMEM_STORE) begin
          responses.push_back(r);
          dmem.miss_valid <= (dmem.req_kind == DMEM_LOAD);
          dmem.miss_tag <= dmem.req_tag;
        end
      end
      model_ready <= !dmem_stall && ($urandom_range(3) != 0);

      if (dmem.resp_valid && dmem.resp_ready) begin
        dmem.resp_valid <= 1'b0;
        if (recs.exists(resp_key) && dut.u_return.held_busy) recs[resp_key].resp_while_held = 1;
        if (dut.u_return.held_busy && dut.u_return.held_release) draining_responses++;
        if (dmem.resp_err) begin
          bus_due.push_back('{warp: recs[resp_key].warp, pc: 32'h0000_1000 + 32'(recs[resp_key].seq) * 4,
                              lane: resp_lane});
          if (dut.u_return.tag_single[dmem.resp_tag]) single_errors++;
        end
      end
      if (!(dmem.resp_valid && !dmem.resp_ready)) begin
        int pick;
        pick = -1;
        foreach (responses[i]) begin
          if (responses[i].due <= cycle) begin
            pick = i;
            break;
          end
        end
        if (pick >= 0 && !resp_hold && (resp_eager || $urandom_range(3) != 0)) begin
          dmem.resp_valid <= 1'b1;
          dmem.resp_tag <= responses[pick].tag;
          dmem.resp_mask <= responses[pick].mask;
          dmem.resp_data <= responses[pick].data;
          dmem.resp_err <= responses[pick].err;
          resp_key = responses[pick].key;
          resp_lane = responses[pick].lane;
          if (responses[pick].fence) recs[responses[pick].key].fence_answered = 1;
          responses.delete(pick);
        end else begin
          dmem.resp_valid <= 1'b0;
        end
      end
    end
    wb.ready <= wb_always || (!wb_stall && ($urandom_range(3) != 0));
    mrfwr.ready <= ($urandom_range(3) != 0);
  end

  // Control unit's kill after an LSU fault: kill_valid and warp_killed two cycles later
  bit kill_on_fault;
  int kill_delay_cta[$];
  longint unsigned kill_delay_at[$];
  bit manual_kill;
  bit revive;

  always @(posedge clk) begin
    ctx.kill_valid <= 1'b0;
    if (revive) begin
      ctx.warp_killed <= '0;
      revive = 0;
    end
    if (manual_kill) begin
      ctx.kill_valid <= 1'b1;
      ctx.kill_cta <= cta_t'(1);
      for (int w = 0; w < 4; w++) ctx.warp_killed[w] <= 1'b1;
      manual_kill = 0;
    end else if (rst_n) begin
      if (fault.valid && fault.cause != FAULT_BUS && !ctx.warp_killed[fault.warp]) begin
        kill_delay_cta.push_back(cta_of(fault.warp));
        kill_delay_at.push_back(cycle + 1);
      end
      if (kill_delay_at.size() != 0 && kill_delay_at[0] <= cycle) begin
        int c;
        c = kill_delay_cta.pop_front();
        void'(kill_delay_at.pop_front());
        ctx.kill_valid <= 1'b1;
        ctx.kill_cta <= cta_t'(c);
        if (kill_on_fault) begin
          for (int w = 0; w < TB_WARPS; w++) if (cta_of(w) == c) ctx.warp_killed[w] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Phase end: drain, then check every instruction and the global memory
  // ---------------------------------------------------------------------
  int unsigned phase_replays;
  int unsigned held_results;
  bit path_check;
  bit want_wb[int unsigned];
  bit want_mrf[int unsigned];
  int unsigned want_registers[int unsigned];

  // One instruction on its own, with the path its data must take
  task automatic expect_path(bit by_wb, bit by_mrf);
    want_wb[new_key] = by_wb;
    want_mrf[new_key] = by_mrf;
    path_check = 1;
  endtask

  task automatic alone(lsu_op_e op, int unsigned warp, mask_t mask, warp_data_t base, bit by_wb, bit by_mrf,
                       string name);
    add(op, warp, mask, base);
    expect_path(by_wb, by_mrf);
    drain(name);
  endtask

  function automatic warp_data_t line_words(int unsigned line, int unsigned offset, int unsigned size);
    warp_data_t a;
    for (int l = 0; l < THREADS; l++) a[l] = GLOBAL_BASE + 128 * line + ((l * size) % 128) + offset;
    return a;
  endfunction

  // Lanes below split read line low and the others line high, one word each
  function automatic warp_data_t two_lines(int unsigned low, int unsigned high, int unsigned split);
    warp_data_t a;
    for (int l = 0; l < THREADS; l++) a[l] = GLOBAL_BASE + 128 * (l < split ? low : high) + 4 * l;
    return a;
  endfunction

  // Only this line of the last instruction added is answered with a bus error
  task automatic fail_line(int unsigned line);
    recs[new_key].one_line_err = 1;
    recs[new_key].err_line = LINE_ADDR_W'((GLOBAL_BASE + 128 * line) >> LINE_OFF_W);
  endtask

  // Lanes reported with the bus errors since the last check, in ascending order
  task automatic expect_bus_lanes(string name, int unsigned want[$]);
    bus_lanes.sort();
    if (bus_lanes != want) fail($sformatf("%s: bus errors with lanes %p, expected %p", name, bus_lanes, want));
    bus_lanes.delete();
  endtask

  task automatic drain(string name);
    longint unsigned start;
    bit open;
    start = cycle;
    do begin
      @(posedge clk);
      open = to_send.size() != 0 || driving || accepted.size() != 0;
      foreach (recs[k]) if (recs[k].completions == 0) open = 1;
      if (cycle - start > 20000) begin
        fail($sformatf("%s: instructions never completed", name));
        foreach (recs[k]) begin
          if (recs[k].completions == 0) begin
            $display("  open: warp %0d seq %0d op %s checked %0d", recs[k].warp, recs[k].seq, recs[k].op.name(),
                     recs[k].checked);
          end
        end
        break;
      end
    end while (open);
    repeat (30) @(posedge clk);

    foreach (recs[k]) begin
      rec_t r;
      r = recs[k];
      if (r.resp_while_held && r.via_wb) begin
        fail($sformatf("%s: warp %0d seq %0d answered while the held register was busy but left by write-back", name,
                       r.warp, r.seq));
      end
      if (path_check && !r.killed && !r.fault) begin
        if (r.via_wb != want_wb[k] || r.via_mrf != want_mrf[k]) begin
          fail($sformatf("%s: %s warp %0d seq %0d data by write-back %0d and MRF port %0d, expected %0d and %0d",
                         name, r.op.name(), r.warp, r.seq, r.via_wb, r.via_mrf, want_wb[k], want_mrf[k]));
        end
      end
      if (r.completions != 1) fail($sformatf("%s: warp %0d seq %0d completed %0d times", name, r.warp, r.seq, r.completions));
      if (r.killed) begin
        if ((r.got_mask & ~r.want_mask) != '0) fail($sformatf("%s: killed warp %0d seq %0d wrote extra lanes", name, r.warp, r.seq));
      end else if (r.got_mask != r.want_mask) begin
        fail($sformatf("%s: %s warp %0d seq %0d wrote lanes %h, expected %h", name, r.op.name(), r.warp, r.seq,
                       r.got_mask, r.want_mask));
      end
      for (int l = 0; l < THREADS; l++) begin
        if (r.got_mask[l] && r.got[l] !== r.want[l]) begin
          fail($sformatf("%s: %s warp %0d seq %0d lane %0d got %h, expected %h", name, r.op.name(), r.warp, r.seq, l,
                         r.got[l], r.want[l]));
        end
      end
    end
    if (mrf_due_beat != '0) fail($sformatf("%s: MRF register write left without beat %0d", name, mrf_due_beat));
    foreach (want_registers[k]) begin
      if (recs[k].mrf_registers != want_registers[k]) begin
        fail($sformatf("%s: warp %0d seq %0d made %0d MRF register writes, expected %0d", name, recs[k].warp,
                       recs[k].seq, recs[k].mrf_registers, want_registers[k]));
      end
    end
    if (exp_reqs.size() != 0) fail($sformatf("%s: %0d expected line requests never sent", name, exp_reqs.size()));
    if (bus_due.size() != 0) fail($sformatf("%s: %0d bus errors never reported", name, bus_due.size()));
    if (replay_count != exp_replays) fail($sformatf("%s: %0d replays, expected %0d", name, replay_count, exp_replays));
    foreach (ref_glob[a]) begin
      if (glob_read(l1_glob, a) !== ref_glob[a]) fail($sformatf("%s: global word %h is %h, expected %h", name, a, glob_read(l1_glob, a), ref_glob[a]));
    end
    foreach (l1_glob[a]) begin
      if (glob_read(ref_glob, a) !== l1_glob[a]) fail($sformatf("%s: global word %h is %h, expected %h", name, a, l1_glob[a], glob_read(ref_glob, a)));
    end
    phase_replays = replay_count;
    foreach (recs[k]) begin
      if (recs[k].via_wb) held_results++;
    end
    recs.delete();
    want_wb.delete();
    want_mrf.delete();
    want_registers.delete();
    path_check = 0;
    replay_count = 0;
    exp_replays = 0;
  endtask

  // ---------------------------------------------------------------------
  // Address patterns
  // ---------------------------------------------------------------------
  function automatic warp_data_t unit_stride(int unsigned start);
    warp_data_t a;
    for (int l = 0; l < THREADS; l++) a[l] = start + 4 * l;
    return a;
  endfunction

  function automatic warp_data_t same_bank(int unsigned start, int unsigned ways);
    warp_data_t a;
    for (int l = 0; l < THREADS; l++) a[l] = start + 4 * (l / ways) + (l % ways) * SMEM_BANKS * 4 * 2;
    return a;
  endfunction

  function automatic warp_data_t random_space(int unsigned kind, int unsigned size);
    warp_data_t a;
    for (int l = 0; l < THREADS; l++) begin
      bit global_lane;
      global_lane = (kind == 1) || (kind == 2 && $urandom_range(1));
      if (global_lane) a[l] = GLOBAL_BASE + 128 * $urandom_range(7) + size * $urandom_range(128 / size - 1);
      else a[l] = 256 * $urandom_range(14) + size * $urandom_range(256 / size - 1);
    end
    return a;
  endfunction

  // Shared loads of both CTA windows, so the model's shared memory is compared
  task automatic read_back_shared();
    for (int w = 0; w < TB_WARPS; w += 4) begin
      for (int a = 0; a < SMEM_SIZE; a += 4 * THREADS) begin
        add(LSU_LW, w, '1, unit_stride(a));
      end
    end
  endtask

  // Is an instruction of CTA 1 in each place at once
  bit show_places;

  function automatic bit killed_everywhere();
    bit in_check;
    bit in_shared;
    bit in_global;
    bit in_result;
    bit in_return;
    in_check = (dut.q_valid && cta_of(dut.q_inst.inst.warp) == 1)
        || (dut.u_agen.g_valid && cta_of(dut.u_agen.gather.inst.warp) == 1);
    in_shared = 0;
    for (int i = 0; i < int'(dut.shared_count); i++) begin
      shared_entry_t e;
      e = dut.u_shared_queue.entry[(dut.u_shared_queue.read_ptr+i)%SHARED_QUEUE_DEPTH];
      if (cta_of(e.done.warp) == 1) in_shared = 1;
    end
    in_global = 0;
    for (int i = 0; i < int'(dut.global_count); i++) begin
      global_entry_t e;
      e = dut.u_global_queue.entry[(dut.u_global_queue.read_ptr+i)%GLOBAL_QUEUE_DEPTH];
      if (cta_of(e.warp) == 1) in_global = 1;
    end
    in_result = 0;
    for (int i = 0; i < RESULT_ENTRIES; i++) begin
      if (dut.u_result.committed[i] && cta_of(dut.u_result.info[i].done.warp) == 1) in_result = 1;
    end
    in_return = 0;
    for (int t = 0; t < LSU_TAGS; t++) begin
      if (dut.u_return.tag_valid[t] && dut.u_return.tag_count[t] != 0 && cta_of(dut.u_return.tag_done[t].warp) == 1) begin
        in_return = 1;
      end
    end
    if (show_places) $display("kill places: check %0d shared %0d global %0d result %0d return %0d", in_check, in_shared,
                              in_global, in_result, in_return);
    return in_check && in_shared && in_global && in_result && in_return;
  endfunction

  // Shared memory of both CTAs from the model's contents
  task automatic fill_shared();
    for (int w = 0; w < TB_WARPS; w += 4) begin
      for (int a = 0; a < SMEM_SIZE; a += 4 * THREADS) begin
        int unsigned base;
        add(LSU_SW, w, '1, unit_stride(a));
        base = cta_base(cta_of(w)) + a;
        for (int l = 0; l < THREADS; l++) begin
          recs[new_key].b[l] = {ref_smem[base+4*l+3], ref_smem[base+4*l+2], ref_smem[base+4*l+1], ref_smem[base+4*l]};
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------
  // Resets of a single edge under traffic
  // ---------------------------------------------------------------------
  localparam int unsigned SHORT_TARGETS = 9;

  lsu_op_e traffic_ops[] = '{LSU_LW, LSU_LB, LSU_LHU, LSU_SW, LSU_SB, LSU_SH, LSU_AMOADD, LSU_AMOSWAP, LSU_AMOCAS,
                             LSU_AMOMAX, LSU_LW, LSU_SW, LSU_AMOADD, LSU_LW};
  bit traffic_stop;
  bit traffic_running;

  function automatic int unsigned open_instructions();
    int unsigned n;
    n = 0;
    foreach (recs[k]) if (recs[k].completions == 0) n++;
    return n;
  endfunction

  // Mixed shared and global instructions and loads of one line, a few queued
  // ahead of the driver and a bounded number open
  task automatic traffic();
    traffic_running = 1'b1;
    while (!traffic_stop) begin
      lsu_op_e op;
      if (to_send.size() > 2 || open_instructions() > 24) begin
        @(posedge clk);
        continue;
      end
      op = traffic_ops[$urandom_range(traffic_ops.size() - 1)];
      if ($urandom_range(4) == 0) begin
        add(LSU_LW, $urandom_range(TB_WARPS - 1), '1, line_words($urandom_range(40), 0, 4));
      end else begin
        add(op, $urandom_range(TB_WARPS - 1), {$urandom(), $urandom()} | 1, random_space($urandom_range(2), op_size(op)));
      end
    end
    traffic_running = 1'b0;
  endtask

  function automatic string target_name(int unsigned target);
    case (target)
      0: return "global load outstanding";
      1: return "line request refused";
      2: return "response taken";
      3: return "MRF write refused";
      4: return "write-back refused";
      5: return "held result";
      6: return "atomic taken";
      7: return "store taken";
      default: return "shared replay";
    endcase
  endfunction

  // Looked at between edges. A handshake target resets one edge later, so
  // that what it handed over is inside the unit at the reset edge.
  function automatic bit target_seen(int unsigned target);
    case (target)
      0: return dut.tags_used != '0 && responses.size() != 0;
      1: return dmem.req_valid && !dmem.req_ready;
      2: return dmem.resp_valid && dmem.resp_ready;
      3: return mrfwr.valid && !mrfwr.ready;
      4: return wb.valid && !wb.ready;
      5: return dut.u_return.held_busy;
      6: return dmem.req_valid && dmem.req_ready && dmem.req_kind == DMEM_ATOMIC;
      7: return dmem.req_valid && dmem.req_ready && dmem.req_kind == DMEM_STORE;
      default: return dut.u_smem.replaying;
    endcase
  endfunction

  function automatic bit target_is_handshake(int unsigned target);
    return target == 2 || target == 6 || target == 7;
  endfunction

  // rst_n low at exactly one rising edge. The scoreboard forgets every
  // instruction and takes the L1 model as the global reference.
  task automatic short_reset(int unsigned target);
    longint unsigned start;
    start = cycle;
    @(negedge clk);
    while (!target_seen(target)) begin
      @(negedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("one-edge reset: no %s in 20000 cycles", target_name(target)));
        break;
      end
    end
    if (target_is_handshake(target)) @(negedge clk);
    $display("one-edge reset at %0d: %s, %0d tags, %0d responses due, %0d instructions open", cycle + 1,
             target_name(target), dut.tags_used, responses.size(), recs.size());
    rst_n = 1'b0;
    @(posedge clk);
    recs.delete();
    accepted.delete();
    to_send.delete();
    exp_reqs.delete();
    exp_replays = 0;
    bus_due.delete();
    bus_lanes.delete();
    kill_delay_cta.delete();
    kill_delay_at.delete();
    foreach (cta_faulted[c]) cta_faulted[c] = 0;
    want_wb.delete();
    want_mrf.delete();
    want_registers.delete();
    path_check = 0;
    ref_glob = l1_glob;
    rst_n <= 1'b1;

    // Reset values in the first cycle, with an instruction able to enter
    @(negedge clk);
    if (dut.tags_used != '0 || dut.shared_count != '0 || dut.global_count != '0 || dut.u_return.held_busy
        || dut.u_smem.replaying) begin
      fail("one-edge reset: tags, queues, held result or replay not cleared");
    end
    if (dmem.req_valid || wb.valid || mrfwr.valid || sched.check_valid || sched.done_long || fault.valid) begin
      fail("one-edge reset: a request, completion or report in the first cycle");
    end
    if (!exec.ready) fail("one-edge reset: instruction refused in the first cycle");
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned fault_key;
    int unsigned kill_key;
    int unsigned stream_n;
    real rate;
    lsu_op_e amos[] = '{LSU_AMOSWAP, LSU_AMOADD, LSU_AMOXOR, LSU_AMOAND, LSU_AMOOR,
                        LSU_AMOMIN, LSU_AMOMAX, LSU_AMOMINU, LSU_AMOMAXU, LSU_AMOCAS};
    lsu_op_e held_ops[] = '{LSU_LW, LSU_LB, LSU_LBU, LSU_LH, LSU_LHU};
    lsu_op_e mix_ops[] = '{LSU_LW, LSU_LB, LSU_LHU, LSU_SW, LSU_SB, LSU_SH, LSU_AMOADD, LSU_AMOSWAP, LSU_AMOCAS,
                           LSU_AMOMAX, LSU_LW, LSU_SW};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    rst_n = 1'b0;
    hold_issue = 0;
    dmem_stall = 0;
    resp_hold = 0;
    resp_eager = 0;
    wb_stall = 0;
    wb_always = 0;
    kill_on_fault = 0;
    manual_kill = 0;
    revive = 0;
    traffic_running = 0;
    resp_delay = 20;
    resp_min_delay = 0;
    ctx.kparam = '0;
    ctx.kparam.smem_bytes = 17'(SMEM_SIZE);
    ctx.kparam.glob_base = GLOBAL_BASE;
    ctx.kparam.glob_limit = GLOBAL_LIMIT;
    ctx.warp_cta = '0;
    for (int w = 0; w < TB_WARPS; w++) ctx.warp_cta[w] = cta_t'(cta_of(w));
    ctx.cta_smem_base = '0;
    ctx.cta_smem_base[1] = SMEM_ADDR_W'(cta_base(1));
    ctx.cta_smem_base[2] = SMEM_ADDR_W'(cta_base(2));
    ctx.warp_killed = '0;
    ctx.rfc_bypass = 1'b0;
    ctx.kernel_start = 1'b0;
    for (int i = 0; i < SMEM_BYTES; i++) ref_smem[i] = 8'(i * 7);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Shared memory of both CTAs starts from known contents
    fill_shared();
    drain("fill");

    // A stream of conflict-free shared loads at one instruction a cycle, or one every two
    // cycles in the small build, with write-back always ready
    wb_always = 1;
    stream_n = 256;
    accepts = 0;
    done_count = 0;
    hold_issue = 1;
    for (int k = 0; k < int'(stream_n); k++) add(LSU_LW, k % TB_WARPS, '1, unit_stride((k * 4 * THREADS) % SMEM_SIZE));
    @(posedge clk);
    hold_issue = 0;
    drain("shared stream");
    rate = real'(stream_n) / real'(last_accept - first_accept + 1);
    $display("shared stream: %0d loads accepted in %0d cycles (%0.3f a cycle), completed in %0d cycles, %0d replays",
             stream_n, last_accept - first_accept + 1, rate, last_done - first_done + 1, phase_replays);
    if (last_accept - first_accept + 1 != (stream_n - 1) * BEATS + 1) fail("shared stream held back by the unit");
    if (last_done - first_done + 1 > (stream_n - 1) * BEATS + 3) fail("shared stream completions fell behind acceptance");
    if (phase_replays != stream_n * (THREADS / SMEM_BANKS - 1)) fail("conflict-free stream replayed");
    wb_always = 0;

    // Replays mixed into a stream: every fourth access has a bank conflict, younger ones wait
    for (int k = 0; k < 160; k++) begin
      int unsigned ways;
      ways = (k % 4 == 0) ? 2 << $urandom_range(3) : 1;
      case (k % 5)
        0, 1, 2: add(LSU_LW, k % TB_WARPS, '1, same_bank(256 * $urandom_range(7), ways));
        3: add(LSU_SW, k % TB_WARPS, '1, same_bank(256 * $urandom_range(7), ways));
        default: add(k % 2 ? LSU_SB : LSU_AMOADD, k % TB_WARPS, {$urandom(), $urandom()},
                     same_bank(256 * $urandom_range(7), ways));
      endcase
    end
    drain("replays");
    $display("replays mixed into a stream: %0d replays", phase_replays);
    if (phase_replays == 0) fail("replay stream made no replays");

    // Directed shared cases: one bank, broadcast, highest lane wins, byte and halfword stores
    begin
      warp_data_t a;
      for (int l = 0; l < THREADS; l++) a[l] = l * SMEM_BANKS * 4;
      add(LSU_SW, 0, '1, a);
      add(LSU_LW, 1, '1, a);
      drain("one bank");
      if (phase_replays != 2 * (THREADS - 1)) fail("one-bank access did not replay once per extra lane");
      for (int l = 0; l < THREADS; l++) a[l] = 64;
      add(LSU_LW, 5, '1, a);
      add(LSU_SW, 6, '1, a);
      add(LSU_LW, 7, '1, a);
      drain("broadcast");
      if (phase_replays != 0) fail("broadcast access replayed");
    end
    for (int k = 0; k < 24; k++) begin
      warp_data_t a;
      int unsigned size;
      size = k % 2 ? 1 : 2;
      for (int l = 0; l < THREADS; l++) a[l] = 512 + $urandom_range(31) * size;
      add(k % 2 ? LSU_SB : LSU_SH, k % TB_WARPS, {$urandom(), $urandom()}, a);
      for (int l = 0; l < THREADS; l++) a[l] = 512 + (l * size) % 32;
      add((k % 4 == 0) ? LSU_LB : (k % 4 == 1) ? LSU_LBU : (k % 4 == 2) ? LSU_LH : LSU_LHU, (k + 1) % TB_WARPS, '1, a);
    end
    // A byte store, then the same word and another word of its bank, back to back
    for (int k = 0; k < 8; k++) begin
      warp_data_t a;
      for (int l = 0; l < THREADS; l++) a[l] = 768 + (l % 4);
      add(LSU_SB, k % TB_WARPS, '1, a);
      add(LSU_LW, (k + 1) % TB_WARPS, '1, a);
      for (int l = 0; l < THREADS; l++) a[l] = 768 + SMEM_BANKS * 4;
      add(k % 2 ? LSU_SH : LSU_SB, (k + 2) % TB_WARPS, '1, a);
      add(LSU_LW, (k + 3) % TB_WARPS, '1, unit_stride(768));
    end
    drain("bytes");

    // Shared atomics in lane order, on one word and on a few
    foreach (amos[k]) begin
      warp_data_t a;
      for (int l = 0; l < THREADS; l++) a[l] = (k % 2) ? 1536 : 1536 + 4 * $urandom_range(3);
      add(amos[k], k % TB_WARPS, '1, a);
      for (int l = 0; l < THREADS; l++) if ($urandom_range(1)) recs[new_key].c[l] = ref_load(cta_of(k % TB_WARPS), a[l]);
    end
    drain("shared atomics");

    // Mixed shared and global instructions of every warp, random readiness everywhere
    for (int k = 0; k < 300; k++) begin
      lsu_op_e op;
      op = mix_ops[$urandom_range(mix_ops.size() - 1)];
      add(op, $urandom_range(TB_WARPS - 1), {$urandom(), $urandom()} | 1, random_space($urandom_range(2), op_size(op)));
      if (k % 50 == 49) begin
        dmem_stall = 1;
        repeat (20) @(posedge clk);
        dmem_stall = 0;
      end
    end
    drain("mixed");

    // Global loads whose threads sit on one line return through write-back, one at a
    // time into the held result register, at every byte offset and under partial masks
    foreach (held_ops[k]) begin
      for (int offset = 0; offset < 4; offset += op_size(held_ops[k])) begin
        alone(held_ops[k], k % TB_WARPS, '1, line_words(3 + k, offset, 4), 1, 0, "held sizes");
      end
    end
    alone(LSU_LW, 1, 32'h00ff_0f0f, line_words(9, 0, 4), 1, 0, "held partial mask");
    alone(LSU_LW, 2, 32'hffff_0000, line_words(9, 0, 4), 1, 0, "held upper half");
    alone(LSU_LW, 3, 32'h0000_8001, line_words(9, 0, 4), 1, 0, "held two threads");

    // Loads that keep the MRF port: two lines, an atomic, a bus error, bypass
    alone(LSU_LW, 4, '1, line_words(10, 64, 4), 0, 1, "two lines");
    alone(LSU_AMOADD, 5, '1, line_words(11, 0, 4), 0, 1, "atomic on one line");
    bus_lanes.delete();
    add(LSU_LW, 6, '1, line_words(12, 0, 4));
    recs[new_key].bus_err = 1;
    expect_path(0, 1);
    drain("bus error");
    expect_bus_lanes("bus error", '{0});

    // A bus error reports the lowest thread that read the failing line, also under a
    // partial mask, for an atomic, beside shared lanes and in the second beat
    add(LSU_LW, 3, '1, two_lines(50, 51, 5));
    fail_line(51);
    expect_path(0, 1);
    drain("bus error on lanes 5 to 31");
    expect_bus_lanes("bus error on lanes 5 to 31", '{5});

    add(LSU_LW, 3, ~32'h0000_0007, two_lines(50, 51, 5));
    fail_line(51);
    expect_path(0, 1);
    drain("bus error, lanes 0 to 2 inactive");
    expect_bus_lanes("bus error, lanes 0 to 2 inactive", '{5});

    add(LSU_LW, 3, ~32'h0000_00e7, two_lines(50, 51, 5));
    fail_line(51);
    expect_path(0, 1);
    drain("bus error, lanes 5 to 7 inactive");
    expect_bus_lanes("bus error, lanes 5 to 7 inactive", '{8});

    add(LSU_AMOADD, 5, '1, two_lines(52, 53, 5));
    fail_line(53);
    expect_path(0, 1);
    drain("atomic bus error");
    expect_bus_lanes("atomic bus error", '{5});

    add(LSU_AMOCAS, 5, ~32'h0000_0007, two_lines(52, 53, 5));
    fail_line(53);
    expect_path(0, 1);
    drain("AMOCAS bus error, lanes 0 to 2 inactive");
    expect_bus_lanes("AMOCAS bus error, lanes 0 to 2 inactive", '{5});

    begin
      warp_data_t a;
      a = two_lines(54, 55, 10);
      for (int l = 5; l < 10; l++) a[l] = 2048 + 4 * l;
      add(LSU_LW, 2, '1, a);
      fail_line(55);
      expect_path(0, 1);
      drain("bus error beside shared lanes");
      expect_bus_lanes("bus error beside shared lanes", '{10});
    end

    add(LSU_LW, 7, 32'hfff0_ffff, two_lines(57, 58, 16));
    fail_line(58);
    expect_path(0, 1);
    drain("bus error in the second beat");
    expect_bus_lanes("bus error in the second beat", '{20});

    begin
      warp_data_t a;
      for (int l = 0; l < THREADS; l++) a[l] = GLOBAL_BASE + 128 * (l < 10 ? 60 : l < 21 ? 61 : 62) + 4 * l;
      add(LSU_LW, 4, '1, a);
      recs[new_key].bus_err = 1;
      expect_path(0, 1);
      drain("bus error on every line");
      expect_bus_lanes("bus error on every line", '{0, 10, 21});
    end

    // A failing load that qualifies for the held result register takes the response
    // stage, and reports its lowest thread from there
    single_errors = 0;
    add(LSU_LW, 6, 32'hffff_ff00, line_words(56, 0, 4));
    fail_line(56);
    expect_path(0, 1);
    drain("held load bus error");
    expect_bus_lanes("held load bus error", '{8});
    add(LSU_LW, 4, 32'hfffc_0000, line_words(59, 0, 4));
    fail_line(59);
    expect_path(0, 1);
    drain("held load bus error in the second beat");
    expect_bus_lanes("held load bus error in the second beat", '{18});
    if (single_errors != 2) fail($sformatf("%0d of 2 failing held loads had a single tag", single_errors));
    ctx.rfc_bypass = 1'b1;
    alone(LSU_LW, 7, '1, line_words(13, 0, 4), 0, 1, "bypass");
    ctx.rfc_bypass = 1'b0;

    // Loads on the MRF port whose threads sit in one beat of the small build, under
    // bypass, as two lines split by beat, and behind a busy held register. Each line is
    // one register write of every beat, so the MRF counts it once.
    ctx.rfc_bypass = 1'b1;
    add(LSU_LW, 2, 32'hffff_0000, line_words(18, 0, 4));
    expect_path(0, 1);
    want_registers[new_key] = 1;
    drain("MRF upper half");
    add(LSU_LW, 3, 32'h0000_ffff, line_words(18, 4, 4));
    expect_path(0, 1);
    want_registers[new_key] = 1;
    drain("MRF lower half");
    ctx.rfc_bypass = 1'b0;
    begin
      warp_data_t a;
      for (int l = 0; l < THREADS; l++) a[l] = GLOBAL_BASE + 128 * (l < 16 ? 19 : 42) + 4 * (l % 16);
      add(LSU_LW, 4, 32'hfff0_0fff, a);
      expect_path(0, 1);
      want_registers[new_key] = 2;
      drain("MRF lines split by beat");
    end
    wb_stall = 1;
    add(LSU_LW, 5, '1, line_words(43, 0, 4));
    expect_path(1, 0);
    repeat (40) @(posedge clk);
    if (!dut.u_return.held_busy) fail("upper half behind a held result: no result in the held register");
    add(LSU_LW, 6, 32'hffff_0000, line_words(44, 0, 4));
    expect_path(0, 1);
    want_registers[new_key] = 1;
    repeat (30) @(posedge clk);
    wb_stall = 0;
    drain("MRF upper half behind a held result");

    // A load to x0 writes nothing on either path
    add(LSU_LW, 0, '1, line_words(14, 0, 4));
    recs[new_key].no_rd = 1;
    expect_path(0, 0);
    drain("destination x0");

    // Write-back refused for 30 cycles: the first load waits in the held register and
    // the second, finding it busy, takes the MRF port
    wb_stall = 1;
    add(LSU_LW, 1, '1, line_words(15, 0, 4));
    expect_path(1, 0);
    repeat (40) @(posedge clk);
    add(LSU_LW, 2, '1, line_words(16, 0, 4));
    expect_path(0, 1);
    repeat (30) @(posedge clk);
    wb_stall = 0;
    drain("held register busy");
    if (dut.tags_used != '0) fail("return tags still in use after the held loads");

    // A held result whose CTA is killed while it waits completes without data
    wb_stall = 1;
    add(LSU_LW, 1, '1, line_words(17, 0, 4));
    kill_key = new_key;
    repeat (40) @(posedge clk);
    if (!dut.u_return.held_busy) fail("kill case: no result in the held register");
    manual_kill = 1;
    repeat (3) @(posedge clk);
    wb_stall = 0;
    repeat (20) @(posedge clk);
    if (recs[kill_key].completions != 1 || recs[kill_key].got_mask != '0) begin
      fail($sformatf("killed held result completed %0d times and wrote lanes %h", recs[kill_key].completions,
                     recs[kill_key].got_mask));
    end
    drain("held result killed");
    revive = 1;
    repeat (2) @(posedge clk);

    // More single-line loads back to back than there are tags, from four warps, with a
    // store, a FENCE and a two-line load among them
    held_results = 0;
    draining_responses = 0;
    for (int k = 0; k < 80; k++) begin
      add(LSU_LW, k % 4, '1, line_words(20 + k % 16, 0, 4));
      if (k == 20) add(LSU_SW, 5, '1, line_words(40, 0, 4));
      if (k == 40) add(LSU_FENCE, 6, '1, '0);
      if (k == 60) add(LSU_LW, 7, '1, line_words(41, 32, 4));
    end
    drain("held stream");
    if (dut.tags_used != '0) fail("return tags still in use after the held stream");
    $display("held stream: %0d of 80 single-line loads returned by write-back, %0d responses in a draining cycle",
             held_results, draining_responses);
    if (held_results == 0) fail("no load of the stream returned by write-back");

    // Faults: misaligned, shared window, global window, each with the lowest lane
    kill_on_fault = 0;
    begin
      warp_data_t a;
      a = unit_stride(2048);
      a[9] = 2048 + 9 * 4 + 2;
      a[20] = 2048 + 20 * 4 + 1;
      add(LSU_SW, 2, '1, a);
      a[9] = 2048 + 9 * 4;
      a[20] = SMEM_SIZE;
      add(LSU_SW, 2, '1, a);
      a[20] = GLOBAL_LIMIT;
      a[25] = GLOBAL_BASE - 4;
      add(LSU_LW, 2, '1, a);
      add(LSU_LW, 2, '1, unit_stride(2048));
    end
    drain("fault causes");

    // Bus errors of eight lines, answered back to back while address-check faults of
    // the other CTA hold the fault port in every cycle of the large build
    bus_lanes.delete();
    bus_waits = 0;
    resp_hold = 1;
    begin
      warp_data_t a;
      for (int l = 0; l < THREADS; l++) a[l] = GLOBAL_BASE + 128 * (64 + l / 4) + 4 * l;
      add(LSU_LW, 5, '1, a);
      recs[new_key].bus_err = 1;
    end
    while (exp_reqs.size() != 0 || responses.size() != 8) @(posedge clk);
    wb_always = 1;
    hold_issue = 1;
    for (int k = 0; k < 24; k++) begin
      warp_data_t a;
      a = unit_stride(2048);
      a[3] = a[3] + 2;
      add(LSU_SW, k % 4, '1, a);
    end
    @(posedge clk);
    hold_issue = 0;
    while (!(fault.valid && fault.cause != FAULT_BUS)) @(posedge clk);
    resp_eager = 1;
    resp_hold = 0;
    drain("bus errors under check faults");
    expect_bus_lanes("bus errors under check faults", '{0, 4, 8, 12, 16, 20, 24, 28});
    $display("bus errors under check faults: %0d cycles with a failing response behind a held bus error",
             bus_waits);
    if (bus_waits == 0) fail("no failing response met a bus error held back by a check fault");
    resp_eager = 0;
    wb_always = 0;

    // A fault on the 20th instruction of a stream: nothing younger of its CTA takes effect
    kill_on_fault = 1;
    for (int k = 0; k < 40; k++) begin
      lsu_op_e op;
      warp_data_t a;
      op = (k % 3 == 0) ? LSU_LW : LSU_SW;
      a = random_space(k % 3, 4);
      if (k == 20) a[7] = a[7] + 2;
      add(op, (k == 20) ? 1 : k % TB_WARPS, '1, a);
      if (k == 20) fault_key = new_key;
    end
    while (to_send.size() != 0 || driving || accepted.size() != 0) @(posedge clk);
    if (!recs[fault_key].fault) fail("stream instruction 20 did not fault");
    foreach (recs[k]) begin
      if (cta_of(recs[k].warp) == 1 && recs[k].order > recs[fault_key].order && !recs[k].dropped) begin
        fail($sformatf("warp %0d seq %0d, younger than the fault of its CTA, was performed", recs[k].warp, recs[k].seq));
      end
      if (cta_of(recs[k].warp) == 2 && recs[k].dropped) fail("instruction of another CTA dropped");
    end
    drain("fault in a stream");
    revive = 1;
    repeat (2) @(posedge clk);

    // Every warp of a CTA faults at one load, some of them after the kill, and the
    // CTA slot then runs again without any of its accesses dropped
    for (int w = 0; w < 4; w++) begin
      warp_data_t a;
      a = unit_stride(256);
      a[3] = GLOBAL_LIMIT + 64;
      add(LSU_LW, w, '1, a);
    end
    drain("all warps fault");
    revive = 1;
    repeat (4) @(posedge clk);
    for (int k = 0; k < 12; k++) add(k % 2 ? LSU_SW : LSU_LW, k % TB_WARPS, '1, random_space(2, 4));
    while (to_send.size() != 0 || driving || accepted.size() != 0) @(posedge clk);
    foreach (recs[k]) if (recs[k].dropped) fail("access of a CTA slot dropped after its kill had ended");
    drain("after the kill");
    kill_on_fault = 0;

    // FENCE behind scattered global stores and conflicting shared stores of its warp
    for (int k = 0; k < 6; k++) begin
      warp_data_t a;
      for (int l = 0; l < THREADS; l++) a[l] = GLOBAL_BASE + 4096 + 128 * l + 4 * $urandom_range(31);
      add(LSU_SW, 2, '1, a);
      add(LSU_LW, 5, '1, unit_stride(1024));
      add(LSU_SW, 2, '1, same_bank(256 * $urandom_range(7), 8));
      add(LSU_LW, 2, '1, random_space(2, 4));
      add(LSU_FENCE, 2, '1, '0);
      add(LSU_LW, 6, '1, same_bank(512, 4));
      if (k % 2) begin
        dmem_stall = 1;
        repeat (15) @(posedge clk);
        dmem_stall = 0;
      end
    end
    drain("fence");

    // Kill with instructions of the CTA in the check stages, both queues, the result
    // entries and the return path at once
    resp_min_delay = 400;
    for (int k = 0; k < 12; k++) add(LSU_LW, k % TB_WARPS, '1, random_space(1, 4));
    repeat (150) @(posedge clk);
    wb_stall = 1;
    dmem_stall = 1;
    for (int k = 0; k < 6; k++) add(LSU_LW, k % 4, '1, random_space(0, 4));
    for (int k = 0; k < 2; k++) add(LSU_SW, k % 4, '1, random_space(1, 4));
    repeat (20) @(posedge clk);
    for (int k = 0; k < 3; k++) add(LSU_LW, k, '1, random_space(2, 4));
    begin
      longint unsigned start;
      start = cycle;
      while (!killed_everywhere() && cycle - start < 40) @(posedge clk);
      if (!killed_everywhere()) begin
        show_places = 1;
        void'(killed_everywhere());
        fail("kill case never had the CTA in every stage and queue");
      end
      manual_kill = 1;
      for (int k = 0; k < 4; k++) add(LSU_SW, k, '1, random_space(2, 4));
      repeat (2) @(posedge clk);
      dmem_stall = 0;
      wb_stall = 0;
      resp_min_delay = 0;
    end
    drain("kill");
    revive = 1;
    repeat (2) @(posedge clk);

    // Shared memory of both CTAs read back against the model
    read_back_shared();
    drain("read back");

    // Resets of one edge with global loads, stores, atomics, responses,
    // write-back and MRF writes in flight, each followed by the checks made
    // after the first reset: shared memory filled, mixed traffic and a read-back
    for (int k = 0; k < 2 * SHORT_TARGETS; k++) begin
      resp_min_delay = (k % 2 == 0) ? 0 : 100;
      traffic_stop = 1'b0;
      fork
        traffic();
      join_none
      repeat ($urandom_range(300, 20)) @(posedge clk);
      short_reset(k % SHORT_TARGETS);
      traffic_stop = 1'b1;
      wait (!traffic_running);
      resp_min_delay = 0;
      fill_shared();
      drain($sformatf("fill after one-edge reset %0d", k));
      for (int i = 0; i < 60; i++) begin
        lsu_op_e op;
        op = mix_ops[$urandom_range(mix_ops.size() - 1)];
        add(op, $urandom_range(TB_WARPS - 1), {$urandom(), $urandom()} | 1, random_space($urandom_range(2), op_size(op)));
      end
      drain($sformatf("mixed after one-edge reset %0d", k));
      read_back_shared();
      drain($sformatf("read back after one-edge reset %0d", k));
    end

    $display("requests %0d, MRF writes %0d, result beats %0d", requests, mrf_writes, wb_data_beats);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_lsu");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "global timeout");
  end

endmodule
