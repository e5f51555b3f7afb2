// Load-store unit testbench: shared banks, address checks and coalescing against a model
module tb_lsu;
  import aby_pkg::*;

  localparam logic [31:0] GLOBAL_BASE = 32'h2000_0000;
  localparam logic [31:0] GLOBAL_LIMIT = 32'h2010_0000;
  localparam int unsigned SMEM_SIZE = 4096;
  localparam int unsigned CTA_BASE = 8192;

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
  aby_mrfwr_if mrfwr ();
  aby_dmem_if dmem ();
  aby_lsu_sched_if sched ();
  aby_fault_if fault ();
  aby_count_if count ();

  aby_lsu dut (
    .clk   (clk),
    .rst_n (rst_n),
    .ctx   (ctx.unit),
    .exec  (exec.unit),
    .wb    (wb.unit),
    .mrfwr (mrfwr.src),
    .dmem  (dmem.lsu),
    .sched (sched.lsu),
    .fault (fault.src),
    .count (count.lsu)
  );

  int unsigned errors;
  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (dut.u_smem.bank_en != '0) $display("%0d smem en %h we %0d row0 %0d data0 %h state %s", cycle,
                                             dut.u_smem.bank_en, dut.u_smem.bank_we, dut.u_smem.bank_row[0],
                                             dut.u_smem.bank_wdata[0], dut.u_smem.state.name());
      if (wb.valid && wb.ready) $display("%0d WB wr %0d last %0d data0 %h", cycle, wb.wr_en, wb.last, wb.data[0]);
      if (exec.valid && exec.ready) $display("%0d EXEC op %0d a0 %h b0 %h", cycle, exec.inst.uop.op, exec.a[0], exec.b[0]);
    end
  end
  int unsigned n_threads = THREADS;
  int unsigned n_lanes = LANES;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // ---------------------------------------------------------------------
  // Reference model: shared bytes of the CTA and global words
  // ---------------------------------------------------------------------
  logic [7:0] ref_smem[SMEM_SIZE];
  word_t ref_glob[int unsigned];
  word_t l1_glob[int unsigned];

  function automatic word_t initial_word(int unsigned addr);
    return (addr * 32'h0101_0F1B) ^ 32'hA5A5_3C3C;
  endfunction

  function automatic word_t glob_read(ref word_t mem[int unsigned], input int unsigned addr);
    return mem.exists(addr) ? mem[addr] : initial_word(addr);
  endfunction

  function automatic word_t ref_load(int unsigned addr);
    word_t w;
    if (addr < 32'h0001_0000) begin
      int unsigned a;
      a = addr & ~3;
      w = {ref_smem[a+3], ref_smem[a+2], ref_smem[a+1], ref_smem[a]};
    end else begin
      w = glob_read(ref_glob, addr & ~3);
    end
    return w;
  endfunction

  function automatic void ref_store_word(int unsigned addr, word_t w);
    if (addr < 32'h0001_0000) begin
      int unsigned a;
      a = addr & ~3;
      {ref_smem[a+3], ref_smem[a+2], ref_smem[a+1], ref_smem[a]} = w;
    end else begin
      ref_glob[addr & ~3] = w;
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

  // ---------------------------------------------------------------------
  // dmem responder: a flat memory that answers after a random delay
  // ---------------------------------------------------------------------
  typedef struct {
    logic [DMEM_TAG_W-1:0] tag;
    mask_t mask;
    warp_data_t data;
    longint unsigned due;
  } resp_t;

  resp_t responses[$];
  logic [LINE_ADDR_W-1:0] seen_lines[$];
  mask_t seen_masks[$];
  int unsigned requests;
  int unsigned resp_delay;
  int unsigned resp_min_delay;

  always @(posedge clk) begin
    if (!rst_n) begin
      dmem.req_ready <= 1'b0;
      dmem.resp_valid <= 1'b0;
      dmem.miss_valid <= 1'b0;
      responses.delete();
    end else begin
      dmem.miss_valid <= 1'b0;
      if (dmem.req_valid && dmem.req_ready) begin
        resp_t r;
        requests++;
        seen_lines.push_back(dmem.req_line);
        seen_masks.push_back(dmem.req_mask);
        r.tag = dmem.req_tag;
        r.mask = dmem.req_mask;
        r.due = cycle + resp_min_delay + $urandom_range(resp_delay);
        for (int l = 0; l < n_threads; l++) begin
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
      dmem.req_ready <= ($urandom_range(3) != 0);

      if (dmem.resp_valid && dmem.resp_ready) begin
        dmem.resp_valid <= 1'b0;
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
        if (pick >= 0 && $urandom_range(3) != 0) begin
          dmem.resp_valid <= 1'b1;
          dmem.resp_tag <= responses[pick].tag;
          dmem.resp_mask <= responses[pick].mask;
          dmem.resp_data <= responses[pick].data;
          dmem.resp_err <= 1'b0;
          responses.delete(pick);
        end else begin
          dmem.resp_valid <= 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Outputs collected per instruction
  // ---------------------------------------------------------------------
  int unsigned completions;
  int unsigned checks;
  int unsigned faults;
  bit last_check_fault;
  bit last_check_long;
  fault_e last_cause;
  logic [4:0] last_lane;
  warp_data_t got_data;
  mask_t got_mask;
  int unsigned wb_data_beats;
  bit wb_stall;
  int unsigned mrf_writes;
  int unsigned kills;

  always @(posedge clk) begin
    if (rst_n) begin
      if (wb.valid && wb.ready && wb.wr_en && ctx.warp_killed[wb.warp]) begin
        fail("write-back of a killed warp");
      end
      if (mrfwr.valid && mrfwr.ready && ctx.warp_killed[mrfwr.warp]) begin
        fail("MRF write of a killed warp");
      end
      if (sched.check_valid) begin
        checks++;
        last_check_fault = sched.check_fault;
        last_check_long = sched.check_long;
      end
      if (fault.valid) begin
        faults++;
        last_cause = fault.cause;
        last_lane = fault.lane;
      end
      if (wb.valid && wb.ready) begin
        if (wb.wr_en) begin
          wb_data_beats++;
          for (int l = 0; l < n_lanes; l++) begin
            if (wb.mask[int'(wb.beat) * LANES + l]) begin
              got_data[int'(wb.beat) * LANES + l] = wb.data[l];
              got_mask[int'(wb.beat) * LANES + l] = 1'b1;
            end
          end
        end
        if (wb.last) completions++;
      end
      if (mrfwr.valid && mrfwr.ready) begin
        mrf_writes++;
        for (int l = 0; l < n_lanes; l++) begin
          if (mrfwr.mask[l]) begin
            if (got_mask[int'(mrfwr.beat) * LANES + l]) fail("lane written twice");
            got_data[int'(mrfwr.beat) * LANES + l] = mrfwr.data[l];
            got_mask[int'(mrfwr.beat) * LANES + l] = 1'b1;
          end
        end
      end
    end
    wb.ready <= !wb_stall && ($urandom_range(3) != 0);
    mrfwr.ready <= ($urandom_range(3) != 0);
  end

  // Write-back handshake: an offered beat stays unchanged until it is taken.
  // wr_en and data are left out because a kill may drop the data of a waiting beat.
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
  int unsigned seq_completions[int unsigned];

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
      if (wb_waiting && (!wb.valid || wb_now != wb_offered)) begin
        fail($sformatf("write-back changed before ready: warp %0d seq %0d beat %0d became valid %0d warp %0d seq %0d beat %0d",
                       wb_offered.warp, wb_offered.seq, wb_offered.beat, wb.valid, wb.warp, wb.seq, wb.beat));
      end
      if (wb.valid && wb.ready && wb.last) begin
        seq_completions[int'(wb.seq)] = seq_completions.exists(int'(wb.seq)) ? seq_completions[int'(wb.seq)] + 1 : 1;
      end
      wb_waiting <= wb.valid && !wb.ready;
      wb_offered <= wb_now;
    end
  end

  // ---------------------------------------------------------------------
  // Instruction driver and checker
  // ---------------------------------------------------------------------
  lsu_op_e i_op;
  mask_t i_mask;
  warp_data_t i_base;
  logic [31:0] i_imm;
  warp_data_t i_b;
  warp_data_t i_c;
  seq_t seq;

  // Reference results and memory, in lane order
  task automatic model(bit expect_fault, output warp_data_t want, output mask_t want_mask);
    bit is_fence;
    is_fence = (i_op == LSU_FENCE);
    want_mask = '0;
    if (!expect_fault && !is_fence) begin
      for (int l = 0; l < n_threads; l++) begin
        int unsigned a;
        word_t w;
        if (!i_mask[l]) continue;
        a = i_base[l] + (op_is_load(i_op) || op_is_store(i_op) ? i_imm : 0);
        w = ref_load(a);
        if (op_is_load(i_op)) begin
          logic [7:0] bv;
          logic [15:0] hv;
          bv = w[(a % 4)*8+:8];
          hv = w[((a % 4) / 2)*16+:16];
          case (i_op)
            LSU_LB: want[l] = {{24{bv[7]}}, bv};
            LSU_LBU: want[l] = {24'd0, bv};
            LSU_LH: want[l] = {{16{hv[15]}}, hv};
            LSU_LHU: want[l] = {16'd0, hv};
            default: want[l] = w;
          endcase
          want_mask[l] = 1'b1;
        end else if (op_is_store(i_op)) begin
          case (i_op)
            LSU_SB: w[(a % 4)*8+:8] = i_b[l][7:0];
            LSU_SH: w[((a % 4) / 2)*16+:16] = i_b[l][15:0];
            default: w = i_b[l];
          endcase
          ref_store_word(a, w);
        end else begin
          want[l] = w;
          want_mask[l] = 1'b1;
          ref_store_word(a, amo(i_op, w, (i_op == LSU_AMOCAS) ? i_c[l] : i_b[l], i_b[l]));
        end
      end
    end
  endtask

  function automatic issue_t make_inst();
    issue_t inst;
    inst = '0;
    inst.uop.unit = UNIT_LSU;
    inst.uop.op = 6'(i_op);
    inst.uop.imm = i_imm;
    inst.uop.rd = 6'd9;
    inst.uop.rd_en = !op_is_store(i_op) && (i_op != LSU_FENCE);
    inst.uop.pc = 32'h0000_1000 + 32'(seq) * 4;
    inst.uop.is_mem = 1'b1;
    inst.warp = warp_t'(3);
    inst.seq = seq;
    inst.mask = i_mask;
    return inst;
  endfunction

  task automatic send(issue_t inst);
    for (int b = 0; b < BEATS; b++) begin
      exec.valid <= 1'b1;
      exec.inst <= inst;
      exec.beat <= beat_t'(b);
      exec.a <= i_base[b*LANES+:LANES];
      exec.b <= i_b[b*LANES+:LANES];
      exec.c <= i_c[b*LANES+:LANES];
      @(posedge clk);
      while (!exec.ready) @(posedge clk);
    end
    exec.valid <= 1'b0;
  endtask

  // Run one instruction to completion and check it against the model
  task automatic run(bit expect_fault, fault_e cause, int unsigned lane);
    issue_t inst;
    warp_data_t want;
    mask_t want_mask;
    int unsigned completions_before;
    int unsigned checks_before;
    int unsigned faults_before;
    int unsigned requests_before;
    longint unsigned start;
    bit is_fence;

    is_fence = (i_op == LSU_FENCE);
    inst = make_inst();
    seq++;

    model(expect_fault, want, want_mask);

    completions_before = completions;
    checks_before = checks;
    faults_before = faults;
    requests_before = requests;
    got_mask = '0;
    start = cycle;

    send(inst);

    while (completions == completions_before) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail($sformatf("%s never completed", i_op.name()));
        return;
      end
    end
    @(posedge clk);

    if (checks != checks_before + 1) fail("address check not reported exactly once");
    if (!is_fence && last_check_fault != expect_fault) fail($sformatf("%s check fault %0d, expected %0d", i_op.name(), last_check_fault, expect_fault));
    if (completions != completions_before + 1) fail("instruction completed more than once");
    if (expect_fault) begin
      if (faults != faults_before + 1) fail("fault not reported");
      if (last_cause != cause || last_lane != 5'(lane)) fail($sformatf("fault cause %s lane %0d, expected %s lane %0d", last_cause.name(), last_lane, cause.name(), lane));
      if (requests != requests_before) fail("faulting instruction reached memory");
    end else begin
      if (got_mask != want_mask) fail($sformatf("%s lanes written %h, expected %h", i_op.name(), got_mask, want_mask));
      for (int l = 0; l < n_threads; l++) begin
        if (want_mask[l] && got_data[l] !== want[l]) fail($sformatf("%s lane %0d got %h, expected %h", i_op.name(), l, got_data[l], want[l]));
      end
    end
  endtask

  // Kill of warp 3's CTA, armed by run_killed and fired after the given number
  // of shared replays or at the first dmem request
  bit kill_armed;
  bit kill_at_request;
  int unsigned kill_after_replays;
  int unsigned kill_requests_start;
  int unsigned kill_replays_start;
  int unsigned kill_completions_start;
  bit killed_in_flight;

  always @(posedge clk) begin
    if (kill_armed && (kill_at_request ? requests != kill_requests_start
                                       : replay_count >= kill_replays_start + kill_after_replays)) begin
      killed_in_flight = (completions == kill_completions_start);
      ctx.warp_killed[3] <= 1'b1;
      kill_armed = 0;
    end
  end

  // Run one instruction whose CTA is killed while it is in flight. It must
  // complete exactly once and write nothing after the kill.
  task automatic run_killed(int unsigned after_replays, bit at_request);
    issue_t inst;
    warp_data_t want;
    mask_t want_mask;
    int unsigned wb_beats_before;
    int unsigned mrf_writes_before;
    longint unsigned start;

    inst = make_inst();
    seq++;
    model(0, want, want_mask);
    wb_beats_before = wb_data_beats;
    mrf_writes_before = mrf_writes;
    kill_completions_start = completions;
    kill_requests_start = requests;
    kill_replays_start = replay_count;
    kill_after_replays = after_replays;
    kill_at_request = at_request;
    killed_in_flight = 0;
    kill_armed = 1;
    start = cycle;

    send(inst);
    while (completions == kill_completions_start) begin
      @(posedge clk);
      if (cycle - start > 5000) begin
        fail($sformatf("killed %s never completed", i_op.name()));
        break;
      end
    end
    kill_armed = 0;
    repeat (40) @(posedge clk);

    if (!killed_in_flight) fail($sformatf("kill missed the %s in flight", i_op.name()));
    if (completions != kill_completions_start + 1) fail("killed instruction did not complete exactly once");
    if (wb_data_beats != wb_beats_before || mrf_writes != mrf_writes_before) begin
      fail($sformatf("killed %s wrote %0d result beats and %0d MRF beats", i_op.name(),
                     wb_data_beats - wb_beats_before, mrf_writes - mrf_writes_before));
    end
    kills++;

    // The CTA's slots are freed once the instruction has completed
    ctx.warp_killed[3] <= 1'b0;
    @(posedge clk);
  endtask

  // A global load is left waiting on its lines while a shared load or store of
  // the same warp runs. Write-back is stalled until the shared instruction is
  // offered and the global completion is queued behind it, and both must then
  // complete exactly once with their data.
  int unsigned stalled_pairs;

  task automatic run_stalled_pair(lsu_op_e shared_op, int unsigned hold);
    issue_t global_inst;
    issue_t shared_inst;
    warp_data_t want_global;
    warp_data_t want_shared;
    mask_t mask_global;
    mask_t mask_shared;
    longint unsigned start;
    int unsigned global_seq;
    int unsigned shared_seq;
    bit offered;

    got_mask = '0;
    seq_completions.delete();
    wb_stall = 1'b1;
    resp_min_delay = 40;

    // Global load on the odd threads
    lanes_all();
    i_op = LSU_LW;
    for (int l = 0; l < n_threads; l++) begin
      i_mask[l] = l % 2;
      i_base[l] = GLOBAL_BASE + 1024 + 4 * $urandom_range(63);
    end
    global_inst = make_inst();
    global_seq = int'(seq);
    seq++;
    model(0, want_global, mask_global);
    send(global_inst);

    // Shared access on the even threads
    lanes_all();
    i_op = shared_op;
    for (int l = 0; l < n_threads; l++) begin
      i_mask[l] = !(l % 2);
      i_base[l] = 2048 + 4 * l;
    end
    shared_inst = make_inst();
    shared_inst.uop.rd = 6'd10;
    shared_seq = int'(seq);
    seq++;
    model(0, want_shared, mask_shared);
    send(shared_inst);

    // Stalled with both completions ready
    start = cycle;
    offered = 0;
    while (!offered) begin
      @(posedge clk);
      offered = wb.valid && int'(wb.seq) == shared_seq && dut.done_valid;
      if (cycle - start > 2000) break;
    end
    if (offered) begin
      repeat (hold) @(posedge clk);
      if (!(wb.valid && int'(wb.seq) == shared_seq)) fail($sformatf("stalled %s left the write-back port", shared_op.name()));
      stalled_pairs++;
    end else begin
      fail($sformatf("%s never offered alongside a queued global completion", shared_op.name()));
    end
    wb_stall = 1'b0;
    resp_min_delay = 0;

    // Both complete once, each with its own lanes
    start = cycle;
    while (!seq_completions.exists(global_seq) || !seq_completions.exists(shared_seq)) begin
      @(posedge clk);
      if (cycle - start > 2000) break;
    end
    repeat (20) @(posedge clk);
    foreach (seq_completions[s]) begin
      if ((s == global_seq || s == shared_seq) && seq_completions[s] != 1) begin
        fail($sformatf("seq %0d completed %0d times", s, seq_completions[s]));
      end
    end
    if (!seq_completions.exists(global_seq)) fail("global load behind the stall never completed");
    if (!seq_completions.exists(shared_seq)) fail($sformatf("stalled %s never completed", shared_op.name()));
    if (got_mask != (mask_global | mask_shared)) begin
      fail($sformatf("stalled pair wrote lanes %h, expected %h", got_mask, mask_global | mask_shared));
    end
    for (int l = 0; l < n_threads; l++) begin
      if (mask_global[l] && got_data[l] !== want_global[l]) fail($sformatf("global lane %0d got %h, expected %h", l, got_data[l], want_global[l]));
      if (mask_shared[l] && got_data[l] !== want_shared[l]) fail($sformatf("shared lane %0d got %h, expected %h", l, got_data[l], want_shared[l]));
    end
  endtask

  // Lane helpers
  task automatic lanes_all();
    i_mask = '1;
    i_imm = 0;
    for (int l = 0; l < n_threads; l++) begin
      i_b[l] = $urandom();
      i_c[l] = $urandom();
    end
  endtask

  // Replays as the host counter sees them
  int unsigned replay_count;
  int unsigned replays_before;

  always @(posedge clk) begin
    if (!rst_n) replay_count <= 0;
    else if (count.smem_replay) replay_count <= replay_count + 1;
  end

  function automatic int unsigned replays();
    return replay_count;
  endfunction

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  initial begin
    int unsigned seed;
    lsu_op_e amos[] = '{LSU_AMOSWAP, LSU_AMOADD, LSU_AMOXOR, LSU_AMOAND, LSU_AMOOR,
                        LSU_AMOMIN, LSU_AMOMAX, LSU_AMOMINU, LSU_AMOMAXU, LSU_AMOCAS};
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    errors = 0;
    kills = 0;
    kill_armed = 0;
    seq = 0;
    rst_n = 1'b0;
    exec.valid = 1'b0;
    wb_stall = 1'b0;
    resp_delay = 20;
    resp_min_delay = 0;
    ctx.kparam = '0;
    ctx.kparam.smem_bytes = 17'(SMEM_SIZE);
    ctx.kparam.glob_base = GLOBAL_BASE;
    ctx.kparam.glob_limit = GLOBAL_LIMIT;
    ctx.warp_cta = '0;
    ctx.warp_cta[3] = cta_t'(1);
    ctx.cta_smem_base = '0;
    ctx.cta_smem_base[1] = SMEM_ADDR_W'(CTA_BASE);
    ctx.warp_killed = '0;
    ctx.kernel_start = 1'b0;
    for (int i = 0; i < SMEM_SIZE; i++) ref_smem[i] = 8'(i * 7);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Shared memory starts from known contents, written word by word
    for (int w = 0; w < SMEM_SIZE / 4; w += THREADS) begin
      lanes_all();
      i_op = LSU_SW;
      for (int l = 0; l < n_threads; l++) begin
        i_base[l] = (w + l) * 4;
        i_b[l] = {ref_smem[(w+l)*4+3], ref_smem[(w+l)*4+2], ref_smem[(w+l)*4+1], ref_smem[(w+l)*4]};
      end
      run(0, FAULT_NONE, 0);
    end

    // Consecutive words take one pass per bank row
    replays_before = replays();
    lanes_all();
    i_op = LSU_LW;
    for (int l = 0; l < n_threads; l++) i_base[l] = 256 + l * 4;
    run(0, FAULT_NONE, 0);
    // Consecutive words spread over every bank, two passes when there are fewer banks than lanes
    if (replays() - replays_before != THREADS / SMEM_BANKS - 1) fail("consecutive words replayed");

    // All lanes on one bank: one lane a pass
    replays_before = replays();
    lanes_all();
    i_op = LSU_SW;
    for (int l = 0; l < n_threads; l++) i_base[l] = l * SMEM_BANKS * 4;
    run(0, FAULT_NONE, 0);
    i_op = LSU_LW;
    run(0, FAULT_NONE, 0);
    $display("one bank: %0d replays for a store and a load", replays() - replays_before);
    if (replays() - replays_before != 2 * (THREADS - 1)) fail("one-bank access did not replay once per extra lane");

    // Broadcast of one address
    replays_before = replays();
    lanes_all();
    i_op = LSU_LW;
    for (int l = 0; l < n_threads; l++) i_base[l] = 64;
    run(0, FAULT_NONE, 0);
    if (replays() != replays_before) fail("broadcast load replayed");

    // Stores of all lanes to one word: the highest lane wins
    lanes_all();
    i_op = LSU_SW;
    for (int l = 0; l < n_threads; l++) i_base[l] = 128;
    run(0, FAULT_NONE, 0);
    i_op = LSU_LW;
    run(0, FAULT_NONE, 0);

    // Byte and halfword stores, then every load width
    for (int k = 0; k < 20; k++) begin
      lanes_all();
      i_mask = {$urandom(), $urandom()};
      i_op = k % 2 ? LSU_SB : LSU_SH;
      for (int l = 0; l < n_threads; l++) i_base[l] = 512 + $urandom_range(31) * (k % 2 ? 1 : 2);
      run(0, FAULT_NONE, 0);
      i_op = (k % 4 == 0) ? LSU_LB : (k % 4 == 1) ? LSU_LBU : (k % 4 == 2) ? LSU_LH : LSU_LHU;
      i_mask = '1;
      for (int l = 0; l < n_threads; l++) i_base[l] = 512 + l * (i_op == LSU_LB || i_op == LSU_LBU ? 1 : 2) % 32;
      run(0, FAULT_NONE, 0);
    end

    // Shared atomics in lane order, on one word and on a few
    foreach (amos[k]) begin
      lanes_all();
      i_op = amos[k];
      for (int l = 0; l < n_threads; l++) begin
        i_base[l] = (k % 2) ? 1024 : 1024 + 4 * $urandom_range(3);
        if ($urandom_range(1)) i_c[l] = ref_load(i_base[l]);
      end
      run(0, FAULT_NONE, 0);
    end

    // Faults before any access: misaligned, shared window, global window
    lanes_all();
    i_op = LSU_SW;
    for (int l = 0; l < n_threads; l++) i_base[l] = 2048 + l * 4;
    i_base[9] = 2048 + 9 * 4 + 2;
    i_base[20] = 2048 + 20 * 4 + 1;
    run(1, FAULT_MISALIGNED, 9);
    i_base[9] = 2048 + 9 * 4;
    i_base[20] = SMEM_SIZE;
    run(1, FAULT_WINDOW, 20);
    i_base[20] = GLOBAL_LIMIT;
    i_base[25] = GLOBAL_BASE - 4;
    run(1, FAULT_WINDOW, 20);
    i_op = LSU_LW;
    for (int l = 0; l < n_threads; l++) i_base[l] = 2048 + l * 4;
    run(0, FAULT_NONE, 0);

    // Coalescing into lines in lowest-lane order
    for (int k = 0; k < 30; k++) begin
      int unsigned first;
      lanes_all();
      i_mask = {$urandom(), $urandom()} | 1;
      i_op = (k % 3 == 0) ? LSU_SW : (k % 3 == 1) ? LSU_LW : LSU_LHU;
      for (int l = 0; l < n_threads; l++) begin
        i_base[l] = GLOBAL_BASE + 128 * $urandom_range(5) + 4 * $urandom_range(31);
      end
      first = seen_lines.size();
      run(0, FAULT_NONE, 0);
      begin
        mask_t left;
        left = i_mask;
        for (int r = first; r < seen_lines.size(); r++) begin
          int lowest;
          mask_t want_lanes;
          lowest = -1;
          for (int l = 0; l < n_threads; l++) if (left[l] && lowest < 0) lowest = l;
          want_lanes = '0;
          for (int l = 0; l < n_threads; l++) begin
            if (left[l] && (i_base[l] >> LINE_OFF_W) == (i_base[lowest] >> LINE_OFF_W)) want_lanes[l] = 1'b1;
          end
          if (seen_lines[r] != LINE_ADDR_W'(i_base[lowest] >> LINE_OFF_W) || seen_masks[r] != want_lanes) begin
            fail($sformatf("coalesced request %0d: line %h mask %h, expected line %h mask %h", r - first,
                           seen_lines[r], seen_masks[r], i_base[lowest] >> LINE_OFF_W, want_lanes));
          end
          left &= ~want_lanes;
        end
        if (left != '0) fail("lanes left without a request");
      end
    end

    // Global atomics, a fence, and a load that mixes shared and global lanes
    lanes_all();
    i_op = LSU_AMOADD;
    for (int l = 0; l < n_threads; l++) i_base[l] = GLOBAL_BASE + 4 * (l % 3);
    run(0, FAULT_NONE, 0);
    i_op = LSU_FENCE;
    i_mask = '1;
    run(0, FAULT_NONE, 0);
    lanes_all();
    i_op = LSU_LW;
    for (int l = 0; l < n_threads; l++) i_base[l] = (l % 2) ? GLOBAL_BASE + 4 * l : 2048 + 4 * l;
    run(0, FAULT_NONE, 0);

    // Write-back stalled with a shared completion offered and a global one queued
    stalled_pairs = 0;
    for (int k = 0; k < 6; k++) begin
      run_stalled_pair(k % 2 ? LSU_SW : LSU_LW, 1 + $urandom_range(8));
    end
    i_op = LSU_LW;
    i_mask = '1;
    for (int l = 0; l < n_threads; l++) i_base[l] = 2048 + 4 * l;
    run(0, FAULT_NONE, 0);

    // CTA killed with shared loads and atomics replaying and global
    // responses still to come. Shared memory of a killed CTA is undefined, so
    // the words it touched are stored again before any later check.
    lanes_all();
    i_op = LSU_LW;
    for (int l = 0; l < n_threads; l++) i_base[l] = l * SMEM_BANKS * 4;
    run_killed(5, 0);
    lanes_all();
    i_op = LSU_AMOADD;
    for (int l = 0; l < n_threads; l++) i_base[l] = 3072;
    run_killed(10, 0);
    lanes_all();
    i_op = LSU_AMOSWAP;
    for (int l = 0; l < n_threads; l++) i_base[l] = 3072 + 4 * (l % 4) * SMEM_BANKS;
    run_killed(1, 0);
    resp_min_delay = 30;
    lanes_all();
    i_op = LSU_LW;
    for (int l = 0; l < n_threads; l++) begin
      i_base[l] = (l % 2) ? GLOBAL_BASE + 256 + 4 * l : l * SMEM_BANKS * 4;
    end
    run_killed(0, 1);
    lanes_all();
    i_op = LSU_AMOADD;
    for (int l = 0; l < n_threads; l++) i_base[l] = GLOBAL_BASE + 512 + 4 * (l % 5);
    run_killed(0, 1);
    resp_min_delay = 0;

    // The warp slot is reused: stores and loads of the same words are intact
    lanes_all();
    i_op = LSU_SW;
    for (int l = 0; l < n_threads; l++) i_base[l] = l * SMEM_BANKS * 4;
    run(0, FAULT_NONE, 0);
    for (int l = 0; l < n_threads; l++) i_base[l] = 3072 + 4 * (l % 4) * SMEM_BANKS;
    run(0, FAULT_NONE, 0);
    i_op = LSU_LW;
    for (int l = 0; l < n_threads; l++) begin
      i_base[l] = (l % 2) ? GLOBAL_BASE + 512 + 4 * (l % 5) : l * SMEM_BANKS * 4;
    end
    run(0, FAULT_NONE, 0);

    // Final memory of the global side
    foreach (ref_glob[a]) begin
      if (glob_read(l1_glob, a) !== ref_glob[a]) fail($sformatf("global word %h is %h, expected %h", a, glob_read(l1_glob, a), ref_glob[a]));
    end

    $display("requests %0d, replays %0d, MRF writes %0d, killed in flight %0d, stalled pairs %0d", requests,
             replays(), mrf_writes, kills, stalled_pairs);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_lsu");
    $finish;
  end

  initial begin
    #2000000;
    $fatal(1, "global timeout");
  end

endmodule
