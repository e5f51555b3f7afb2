// Register path testbench: aby_rfc and aby_mrf against a per-warp register model
module tb_regpath;
  import aby_pkg::*;

  localparam int TW = RFC_SLOTS + 3;
  localparam int NREG = 16;
  localparam int NB = MRF_BANKS;
  localparam int ROWS_PER_WARP = NREG * BEATS / NB;
  localparam int UNITS = 4;
  // Instructions that fill every collector behind a stalled unit. With one
  // beat the first of them goes on into the unit's dispatch flop.
  localparam int BLOCKERS = COLLECTORS + ((BEATS == 1) ? 1 : 0);
  localparam int U_ALU = 0;
  localparam int U_FPU = 1;
  localparam int U_DIV = 2;
  localparam int U_LSU = 3;

  // Instruction kinds of the stimulus
  localparam int K_ALU = 0;
  localparam int K_FPU = 1;
  localparam int K_FMA = 2;
  localparam int K_DIV = 3;
  localparam int K_SLD = 4;
  localparam int K_GLD = 5;
  localparam int K_ST = 6;
  localparam int K_DEAD = 7;
  localparam int K_FLUSH = 8;
  localparam int K_PROMOTE = 9;

  typedef struct {
    int kind;
    int rs[3];
    bit en[3];
    int rd;
    bit rd_en;
    bit [31:0] mask;
    bit [2:0] dead_en;
    int latency;
    int group;
    int start_delay;
    int beat_gap;
    int held;
  } tinst_t;

  typedef struct {
    tinst_t ti;
    int warp;
    int seq;
    int index;
    bit killed;
    bit dispatched;
    bit held;
    int next_beat;
    bit [31:0] exp[3][THREADS];
    bit def[3][THREADS];
  } rec_t;

  typedef struct {
    int key;
    int due;
  } job_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // Interfaces
  aby_ctx_if ctx ();
  aby_launch_if launch ();
  aby_issue_if issue ();
  aby_operand_if operand ();
  aby_slot_if slot ();
  aby_exec_if exec_alu ();
  aby_exec_if exec_fpu ();
  aby_exec_if exec_div ();
  aby_exec_if exec_lsu ();
  aby_wb_if wb_alu ();
  aby_wb_if wb_fpu ();
  aby_wb_if wb_div ();
  aby_wb_if wb_lsu ();
  aby_done_if done ();
  aby_mrfwr_if mrfwr_rfc0 ();
  aby_mrfwr_if mrfwr_rfc1 ();
  aby_mrfwr_if mrfwr_lsu ();
  aby_mrfwr_if mrfwr_ctrl ();
  aby_wq_if wq ();
  aby_count_if count ();
  aby_debug_if dbg ();

  // Kills reach the RFC through ctx.warp_killed here, so no result is discarded early
  assign slot.discard = '0;

  aby_rfc u_rfc (
    .clk    (clk),
    .rst_n  (rst_n),
    .ctx    (ctx.unit),
    .issue  (issue.dst),
    .operand(operand.src),
    .slot   (slot.rfc),
    .wb_alu (wb_alu.wb),
    .wb_fpu (wb_fpu.wb),
    .wb_div (wb_div.wb),
    .wb_lsu (wb_lsu.wb),
    .done   (done.wb),
    .mrfwr0 (mrfwr_rfc0.src),
    .mrfwr1 (mrfwr_rfc1.src),
    .count  (count.rfc)
  );

  aby_mrf u_mrf (
    .clk     (clk),
    .rst_n   (rst_n),
    .ctx     (ctx.unit),
    .launch  (launch.sink),
    .operand (operand.dst),
    .exec_alu(exec_alu.src),
    .exec_fpu(exec_fpu.src),
    .exec_div(exec_div.src),
    .exec_lsu(exec_lsu.src),
    .wr_rfc0 (mrfwr_rfc0.dst),
    .wr_rfc1 (mrfwr_rfc1.dst),
    .wr_lsu  (mrfwr_lsu.dst),
    .wr_ctrl (mrfwr_ctrl.dst),
    .wq      (wq.mrf),
    .count   (count.mrf),
    .dbg     (dbg.mrf)
  );

  // Reference register file
  bit [31:0] ref_value[TW][NREG][THREADS];
  bit ref_def[TW][NREG][THREADS];
  int pend_wr[TW][NREG];
  int inflight[TW];
  int blocking[TW];
  int next_seq[TW];
  int next_index[TW];
  int disp_order[TW][$];
  tinst_t prog[TW][$];
  int unsigned wrng[TW];
  int unsigned digest[TW];
  bit frozen[TW];
  bit killed[TW];
  bit has_slot[TW];
  int slot_of[TW];
  int slot_owner[RFC_SLOTS];
  rec_t recs[int];

  // Loop bounds kept in variables so the simulator does not unroll the loops
  int n_threads = THREADS;
  int n_lanes = LANES;
  int n_regs = NREG;
  int n_sources = 3;
  int n_units = UNITS;
  int n_warps = TW;

  // Run control
  int unsigned program_salt;
  bit gen_random;
  bit allow_kill;
  bit allow_churn;
  bit gen_burst;
  int burst_src_pct;
  int burst_regs;
  bit burst_same_bank;
  bit burst_fill;
  int issue_pct;
  int held_pct = 50;
  int burst_rd[TW];
  int budget[TW];
  int cycle;
  int errors;

  // Counters
  longint cnt_hits, cnt_misses, cnt_elided, cnt_reads, cnt_writes, cnt_conflicts;
  longint exp_sources;
  longint beat0_writes;
  longint dead_hints;

  // Throughput window
  bit stat_on;
  int stat_first;
  int stat_last;
  longint stat_results;
  longint stat_drained;
  longint stat_stalls;
  int stat_peak;
  longint stat_pairs;
  longint stat_blocked;
  longint cover_pairs;
  longint cover_blocked;

  function automatic int unsigned mix(int unsigned x);
    x = x ^ (x >> 16);
    x = x * 32'h7feb352d;
    x = x ^ (x >> 15);
    x = x * 32'h846ca68b;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic int unsigned wrand(int w);
    int unsigned x;
    x = wrng[w];
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    wrng[w] = x;
    return x;
  endfunction

  function automatic int key_of(int w, int seq);
    return w * 256 + seq;
  endfunction

  task automatic fail(string msg);
    $display("ERROR cycle %0d: %s", cycle, msg);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Random instruction of a warp, drawn from the warp's own generator so the
  // stream is the same in every phase
  function automatic tinst_t random_inst(int w);
    tinst_t ti;
    int pick;
    pick = int'(wrand(w) % 100);
    ti.kind = (pick < 32) ? K_ALU : (pick < 47) ? K_FPU : (pick < 55) ? K_FMA :
              (pick < 60) ? K_DIV : (pick < 69) ? K_SLD : (pick < 80) ? K_GLD :
              (pick < 86) ? K_ST : K_DEAD;
    for (int j = 0; j < n_sources; j++) begin
      ti.rs[j] = int'(wrand(w) % NREG);
      ti.en[j] = (wrand(w) % 10) < 7;
    end
    ti.rd = 1 + int'(wrand(w) % (NREG - 1));
    ti.rd_en = 1'b1;
    ti.mask = '1;
    if ((wrand(w) % 10) < 3) begin
      ti.mask = wrand(w);
      if ((wrand(w) % 2) == 0) ti.mask = ti.mask | 32'h0000_ffff;
      if (ti.mask == 0) ti.mask = 32'h1;
    end
    ti.dead_en = '0;
    ti.latency = 0;
    ti.group = 0;
    ti.start_delay = 0;
    ti.beat_gap = -1;
    ti.held = -1;
    case (ti.kind)
      K_ALU, K_DIV: ti.en[2] = 1'b0;
      K_FMA: begin
        ti.rs[2] = ti.rd;
        ti.en[2] = 1'b1;
      end
      K_SLD, K_GLD: begin
        ti.en[1] = 1'b0;
        ti.en[2] = 1'b0;
      end
      K_ST: begin
        ti.en[2] = 1'b0;
        ti.rd_en = 1'b0;
      end
      K_DEAD: begin
        for (int j = 0; j < n_sources; j++) begin
          ti.rs[j] = 1 + int'(wrand(w) % (NREG - 1));
          ti.en[j] = 1'b0;
        end
        ti.dead_en = 3'(wrand(w));
        ti.rd_en   = 1'b0;
      end
      default: ;
    endcase
    return ti;
  endfunction

  function automatic tinst_t make_inst(int kind, int rd, int rs0, int rs1, int rs2,
                                       bit [31:0] mask);
    tinst_t ti;
    ti.kind = kind;
    ti.rs[0] = (rs0 < 0) ? 0 : rs0;
    ti.rs[1] = (rs1 < 0) ? 0 : rs1;
    ti.rs[2] = (rs2 < 0) ? 0 : rs2;
    ti.en[0] = rs0 >= 0;
    ti.en[1] = rs1 >= 0;
    ti.en[2] = rs2 >= 0;
    ti.rd = (rd < 0) ? 0 : rd;
    ti.rd_en = rd >= 0;
    ti.mask = mask;
    ti.dead_en = '0;
    ti.latency = 0;
    ti.group = 0;
    ti.start_delay = 0;
    ti.beat_gap = -1;
    ti.held = -1;
    return ti;
  endfunction

  // Throughput stream: integer and FP results with at most one source, and
  // destinations walking through the registers so that the writes spread
  // over the banks
  function automatic tinst_t burst_inst(int w);
    tinst_t ti;
    int source;
    source = -1;
    burst_rd[w] = (burst_rd[w] % burst_regs) + 1;
    if (int'($urandom % 100) < burst_src_pct && !burst_same_bank) begin
      source = 1 + int'($urandom % (NREG - 1));
    end
    ti = make_inst(($urandom % 2 == 0) ? K_ALU : K_FPU, burst_rd[w], source, -1, -1, '1);

    // Queue-full stream: writes and one read each in the stream's bank, from
    // disjoint registers so that no read waits on the queue and reads keep
    // going first
    if (burst_fill) begin
      int half;
      half = NREG / NB / 2;
      ti.rd = 1 + NB * int'($urandom % half);
      ti.rs[0] = 1 + NB * (half + int'($urandom % half));
      ti.en[0] = 1'b1;
      return ti;
    end

    // Three reads of the destination's bank, one of them sometimes the
    // destination itself, so that writes wait behind reads. Half of the
    // stream is stores, which add reads of that bank but no writes.
    if (burst_same_bank) begin
      for (int j = 0; j < n_sources; j++) begin
        ti.en[j] = 1'b1;
        ti.rs[j] = burst_rd[w] + NB * (1 + int'($urandom % ((NREG - 1 - burst_rd[w]) / NB)));
      end
      if ($urandom % 8 == 0) ti.rs[0] = burst_rd[w];
      if ($urandom % 2 == 0) begin
        ti.kind  = K_ST;
        ti.en[2] = 1'b0;
        ti.rd_en = 1'b0;
      end
    end
    return ti;
  endfunction

  function automatic int unit_of(int kind);
    case (kind)
      K_FPU, K_FMA: return U_FPU;
      K_DIV: return U_DIV;
      K_SLD, K_GLD, K_ST: return U_LSU;
      default: return U_ALU;
    endcase
  endfunction

  function automatic bit is_action(int kind);
    return kind == K_FLUSH || kind == K_PROMOTE;
  endfunction

  function automatic bit inst_ready(int w, tinst_t ti);
    for (int j = 0; j < n_sources; j++) begin
      if (ti.en[j] && pend_wr[w][ti.rs[j]] != 0) return 1'b0;
      if (ti.dead_en[j] && pend_wr[w][ti.rs[j]] != 0) return 1'b0;
    end
    if (ti.rd_en && pend_wr[w][ti.rd] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic issue_t to_issue(int w, int seq, tinst_t ti);
    issue_t inst;
    inst = '0;
    inst.warp = warp_t'(w);
    inst.seq = seq_t'(seq);
    inst.mask = ti.mask;
    inst.has_slot = has_slot[w];
    inst.slot = rfc_slot_t'(slot_of[w]);
    inst.uop.pc = 32'(next_index[w] * 4);
    case (unit_of(
      ti.kind
    ))
      U_FPU:   inst.uop.unit = UNIT_FPU;
      U_DIV:   inst.uop.unit = UNIT_DIV;
      U_LSU:   inst.uop.unit = UNIT_LSU;
      default: inst.uop.unit = UNIT_ALU;
    endcase
    inst.uop.rs1 = reg_t'(ti.rs[0]);
    inst.uop.rs2 = reg_t'(ti.rs[1]);
    inst.uop.rs3 = reg_t'(ti.rs[2]);
    inst.uop.rs1_en = ti.en[0];
    inst.uop.rs2_en = ti.en[1];
    inst.uop.rs3_en = ti.en[2];
    inst.uop.rd = reg_t'(ti.rd);
    inst.uop.rd_en = ti.rd_en;
    inst.uop.is_mem = unit_of(ti.kind) == U_LSU;
    inst.uop.fma_acc = ti.kind == K_FMA;
    inst.uop.dead = ti.kind == K_DEAD;
    inst.uop.dead_en = ti.dead_en;
    return inst;
  endfunction

  // Reference state of a freshly launched warp
  task automatic reset_warp(int w);
    for (int r = 0; r < n_regs; r++) begin
      for (int t = 0; t < n_threads; t++) begin
        ref_value[w][r][t] = (r == HIDDEN_REG) ? mix(32'(w * 1000 + t)) : 32'h0;
        ref_def[w][r][t]   = 1'b1;
      end
      pend_wr[w][r] = 0;
    end
  endtask

  // Issue lanes
  bit lane_busy[ISSUE_W];
  int lane_warp[ISSUE_W];

  // Units: pending completions and write-back drivers
  job_t done_jobs[UNITS][$];
  bit port_busy[UNITS];
  int port_key[UNITS];
  int port_beat[UNITS];
  int port_gap[UNITS];
  bit port_data_phase[UNITS];
  int exec_ready_pct[UNITS];

  // Global load data drivers
  job_t lsu_data_jobs[$];
  bit gld_busy;
  int gld_key;
  int gld_beat;

  // Group release for same-cycle write-backs. A directed case can hold one
  // group back until a monitor sees the pipeline state it waits for.
  int group_size[int];
  int gate_group;

  // Flush jobs
  typedef struct {
    int warp;
    bit drop;
  } flush_job_t;
  flush_job_t flush_jobs[$];
  int fl_state;
  int fl_warp;
  bit fl_drop;
  // With flush_overlap set, the next write-back flush is requested while the
  // current one is still walking, so that the RFC holds it back
  bit flush_overlap;
  int ov_warp;

  // Relaunch
  int rl_state;
  int rl_warp;
  int rl_beat;

  bit assigned;

  // Queue-full stimulus. The RFC ports push on credits, and the LSU and
  // control ports are ready only while the queue has room for them beyond the
  // credits and the RFC pushes of the cycle, so a full queue counts the places
  // promised as credits. At the falling edge, once the readies have settled,
  // we add LSU and control writes that keep the queue at half full in cycles
  // in which reads hold the stream's bank, or take its last free places in a
  // cycle in which nothing retires. The writes go to an idle warp whose hidden
  // register and one other register share the stream's bank.
  bit fill_on;
  bit fill_pulse;
  int fill_warp;
  int fill_reg;
  longint fill_pushes;
  longint fill_cycles;

  always @(negedge clk) begin
    int fill_total;
    int depth;
    bit held;
    bit quiet;
    bit fill_two;
    bit fill_one;
    if (fill_pulse) begin
      mrfwr_lsu.valid  = 1'b0;
      mrfwr_ctrl.valid = 1'b0;
      fill_pulse = 1'b0;
    end
    depth = $size(u_mrf.wq_entry_valid);
    fill_total = int'(u_mrf.wq_count) + 2;
    held = u_mrf.write_grant == '0 && u_mrf.read_any[(fill_warp+fill_reg)%NB];
    quiet = u_mrf.write_grant == '0;
    fill_two = mrfwr_ctrl.ready && ((held && fill_total <= depth / 2) || (quiet && fill_total == depth));
    fill_one = !fill_two && quiet && mrfwr_lsu.ready && fill_total == depth + 1;
    if (fill_on && rst_n && (fill_two || fill_one)) begin
      mrfwr_lsu.warp = warp_t'(fill_warp);
      mrfwr_lsu.rd = reg_t'(fill_reg);
      mrfwr_lsu.beat = '0;
      mrfwr_lsu.mask = '1;
      mrfwr_lsu.seq = '0;
      for (int l = 0; l < n_lanes; l++) begin
        mrfwr_lsu.data[l] = mix(32'(fill_pushes * 131 + l));
        ref_value[fill_warp][fill_reg][l] = mrfwr_lsu.data[l];
        ref_def[fill_warp][fill_reg][l] = 1'b1;
      end
      mrfwr_ctrl.warp = warp_t'(fill_warp);
      mrfwr_ctrl.rd = reg_t'(HIDDEN_REG);
      mrfwr_ctrl.beat = '0;
      mrfwr_ctrl.mask = '1;
      mrfwr_ctrl.seq = '0;
      for (int l = 0; l < n_lanes; l++) mrfwr_ctrl.data[l] = ref_value[fill_warp][HIDDEN_REG][l];
      mrfwr_lsu.valid = 1'b1;
      mrfwr_ctrl.valid = fill_two;
      fill_pulse = 1'b1;
      fill_pushes++;
      if (stat_on) stat_results += fill_two ? 2 : 1;
    end
  end

  function automatic bit [31:0] result_value(rec_t rc, int t);
    int unsigned h;
    h = mix(32'(rc.warp * 7919 + rc.index * 104729 + t));
    for (int j = 0; j < n_sources; j++) begin
      if (rc.ti.en[j] && rc.def[j][t]) h = mix(h ^ rc.exp[j][t]);
    end
    return h;
  endfunction

  function automatic int latency_of(int kind);
    case (kind)
      K_ALU, K_DEAD: return 2;
      K_FPU, K_FMA: return 4;
      K_DIV: return 6 + int'($urandom % 16);
      K_SLD: return 3 + int'($urandom % 40);
      K_GLD: return 10 + int'($urandom % 60);
      default: return 3 + int'($urandom % 10);
    endcase
  endfunction

  function automatic bit free_slot_exists(output int s_out);
    for (int s = 0; s < RFC_SLOTS; s++) begin
      if (slot_owner[s] < 0) begin
        s_out = s;
        return 1'b1;
      end
    end
    s_out = -1;
    return 1'b0;
  endfunction

  // Operand check of one dispatched beat
  task automatic check_exec(int u, issue_t inst, beat_t beat, lane_data_t a, lane_data_t b,
                            lane_data_t c);
    int key;
    int w;
    lane_data_t ops[3];
    key = key_of(int'(inst.warp), int'(inst.seq));
    w = int'(inst.warp);
    ops[0] = a;
    ops[1] = b;
    ops[2] = c;
    if (!recs.exists(key)) begin
      fail($sformatf("unit %0d dispatched unknown warp %0d seq %0d", u, w, inst.seq));
      return;
    end
    if (unit_of(recs[key].ti.kind) != u)
      fail($sformatf("warp %0d seq %0d on wrong unit", w, inst.seq));
    if (int'(beat) != recs[key].next_beat) begin
      fail($sformatf(
           "warp %0d seq %0d beat %0d, expected %0d", w, inst.seq, beat, recs[key].next_beat));
    end
    if (beat == 0) begin
      if (disp_order[w].size() == 0 || disp_order[w][0] != int'(inst.seq)) begin
        fail($sformatf("warp %0d seq %0d dispatched out of issue order", w, inst.seq));
      end else begin
        void'(disp_order[w].pop_front());
      end
    end
    recs[key].next_beat++;
    if (!recs[key].killed && !killed[w]) begin
      for (int l = 0; l < n_lanes; l++) begin
        int t;
        t = int'(beat) * LANES + l;
        if (!recs[key].ti.mask[t]) continue;
        for (int j = 0; j < n_sources; j++) begin
          if (!recs[key].ti.en[j]) begin
            if (ops[j][l] != 0)
              fail($sformatf("warp %0d seq %0d source %0d disabled but not zero", w, inst.seq, j));
          end else if (recs[key].def[j][t]) begin
            if (ops[j][l] != recs[key].exp[j][t]) begin
              fail($sformatf(
                   "warp %0d seq %0d src %0d (x%0d) thread %0d: got %08x expected %08x",
                   w,
                   inst.seq,
                   j,
                   recs[key].ti.rs[j],
                   t,
                   ops[j][l],
                   recs[key].exp[j][t]
                   ));
            end
            digest[w] = digest[w] * 31 + ops[j][l];
          end
        end
      end
    end
    if (recs[key].next_beat == BEATS) begin
      job_t job;
      recs[key].dispatched = 1'b1;
      if (recs[key].ti.kind == K_GLD && !recs[key].killed) blocking[w]--;
      job.key = key;
      job.due = cycle +
        ((recs[key].ti.latency > 0) ? recs[key].ti.latency : latency_of(recs[key].ti.kind));
      // A held global load returns its data through wb_lsu, the others through the LSU's
      // MRF port followed by a completion without data
      if (recs[key].ti.kind == K_GLD) begin
        recs[key].held = (recs[key].ti.held >= 0) ? recs[key].ti.held[0] : int'($urandom % 100) < held_pct;
      end
      if (recs[key].ti.kind == K_GLD && !recs[key].held) lsu_data_jobs.push_back(job);
      else done_jobs[u].push_back(job);
    end
  endtask

  // Results whose last beat the RFC took, waiting for done, and the write
  // queue's credits of the cycle before
  int done_wait[UNITS][$];
  bit rfc0_credit;
  bit rfc1_credit;

  // Completion of an instruction, applied when its done arrives
  task automatic complete(int key);
    int w;
    w = recs[key].warp;
    if (recs[key].ti.rd_en) pend_wr[w][recs[key].ti.rd]--;
    inflight[w]--;
    if (recs[key].ti.kind != K_GLD && !recs[key].killed) blocking[w]--;
    recs.delete(key);
  endtask

  // Drive helpers
  task automatic drive_wb(int p, bit valid, rec_t rc, int beat, bit wr_en, bit last);
    warp_t wp;
    lane_data_t d;
    mask_t m;
    bit global_load;
    wp = warp_t'(rc.warp);
    m  = rc.ti.mask;
    global_load = rc.ti.kind == K_GLD && rc.held;
    if (global_load) wr_en = wr_en && !rc.killed && !killed[rc.warp];
    for (int l = 0; l < n_lanes; l++) begin
      int t;
      t = beat * LANES + l;
      d[l] = m[t] ? result_value(rc, t) : $urandom;
    end
    case (p)
      U_ALU: begin
        wb_alu.valid <= valid;
        wb_alu.warp <= wp;
        wb_alu.seq <= seq_t'(rc.seq);
        wb_alu.mask <= m;
        wb_alu.rd <= reg_t'(rc.ti.rd);
        wb_alu.rd_en <= rc.ti.rd_en;
        wb_alu.wr_en <= wr_en;
        wb_alu.global_load <= 1'b0;
        wb_alu.fma_acc <= 1'b0;
        wb_alu.beat <= beat_t'(beat);
        wb_alu.last <= last;
        wb_alu.data <= d;
        wb_alu.pc <= '0;
        wb_alu.rd_fp <= 1'b0;
      end
      U_FPU: begin
        wb_fpu.valid <= valid;
        wb_fpu.warp <= wp;
        wb_fpu.seq <= seq_t'(rc.seq);
        wb_fpu.mask <= m;
        wb_fpu.rd <= reg_t'(rc.ti.rd);
        wb_fpu.rd_en <= rc.ti.rd_en;
        wb_fpu.wr_en <= wr_en;
        wb_fpu.global_load <= 1'b0;
        wb_fpu.fma_acc <= rc.ti.kind == K_FMA;
        wb_fpu.beat <= beat_t'(beat);
        wb_fpu.last <= last;
        wb_fpu.data <= d;
        wb_fpu.pc <= '0;
        wb_fpu.rd_fp <= 1'b1;
      end
      U_DIV: begin
        wb_div.valid <= valid;
        wb_div.warp <= wp;
        wb_div.seq <= seq_t'(rc.seq);
        wb_div.mask <= m;
        wb_div.rd <= reg_t'(rc.ti.rd);
        wb_div.rd_en <= rc.ti.rd_en;
        wb_div.wr_en <= wr_en;
        wb_div.global_load <= 1'b0;
        wb_div.fma_acc <= 1'b0;
        wb_div.beat <= beat_t'(beat);
        wb_div.last <= last;
        wb_div.data <= d;
        wb_div.pc <= '0;
        wb_div.rd_fp <= 1'b0;
      end
      default: begin
        wb_lsu.valid <= valid;
        wb_lsu.warp <= wp;
        wb_lsu.seq <= seq_t'(rc.seq);
        wb_lsu.mask <= m;
        wb_lsu.rd <= reg_t'(rc.ti.rd);
        wb_lsu.rd_en <= rc.ti.rd_en;
        wb_lsu.wr_en <= wr_en;
        wb_lsu.fma_acc <= 1'b0;
        wb_lsu.global_load <= global_load;
        wb_lsu.beat <= beat_t'(beat);
        wb_lsu.last <= last;
        wb_lsu.data <= d;
        wb_lsu.pc <= '0;
        wb_lsu.rd_fp <= 1'b0;
      end
    endcase
  endtask

  function automatic bit has_data(rec_t rc);
    return rc.ti.rd_en && (rc.ti.kind != K_GLD || rc.held) && rc.ti.kind != K_ST && rc.ti.kind != K_DEAD;
  endfunction

  // Begin sending an instruction's result on its port
  task automatic start_port(int p, int key);
    bit data_phase;
    port_busy[p] = 1'b1;
    port_key[p] = key;
    port_beat[p] = 0;
    port_gap[p] = 0;
    data_phase = has_data(recs[key]);
    port_data_phase[p] = data_phase;
    drive_wb(p, 1'b1, recs[key], data_phase ? 0 : BEATS - 1, data_phase, !data_phase || BEATS == 1);
  endtask

  function automatic bit wb_fire(int p);
    case (p)
      U_ALU:   return wb_alu.valid && wb_alu.ready;
      U_FPU:   return wb_fpu.valid && wb_fpu.ready;
      U_DIV:   return wb_div.valid && wb_div.ready;
      default: return wb_lsu.valid && wb_lsu.ready;
    endcase
  endfunction

  function automatic bit wb_valid(int p);
    case (p)
      U_ALU:   return wb_alu.valid;
      U_FPU:   return wb_fpu.valid;
      U_DIV:   return wb_div.valid;
      default: return wb_lsu.valid;
    endcase
  endfunction

  // Apply an accepted result beat to the reference
  task automatic apply_beat(int key, int beat, bit [31:0] mask);
    int w;
    w = recs[key].warp;
    if (recs[key].killed || killed[w]) return;
    for (int l = 0; l < n_lanes; l++) begin
      int t;
      t = beat * LANES + l;
      if (mask[t]) begin
        ref_value[w][recs[key].ti.rd][t] = result_value(recs[key], t);
        ref_def[w][recs[key].ti.rd][t]   = 1'b1;
      end
    end
  endtask

  // Issue the next instruction of warp w on lane i
  task automatic issue_one(int i, int w);
    tinst_t ti;
    rec_t   rc;
    ti = prog[w].pop_front();
    rc.ti = ti;
    rc.warp = w;
    rc.seq = next_seq[w];
    rc.index = next_index[w];
    rc.killed = 1'b0;
    rc.dispatched = 1'b0;
    rc.next_beat = 0;
    for (int j = 0; j < n_sources; j++) begin
      for (int t = 0; t < n_threads; t++) begin
        rc.exp[j][t] = ti.en[j] ? ref_value[w][ti.rs[j]][t] : 32'h0;
        rc.def[j][t] = ti.en[j] ? ref_def[w][ti.rs[j]][t] : 1'b1;
      end
      if (ti.en[j]) exp_sources++;
    end
    if (ti.kind == K_DEAD) begin
      for (int j = 0; j < n_sources; j++) begin
        if (ti.dead_en[j]) begin
          dead_hints++;
          for (int t = 0; t < n_threads; t++) begin
            if (ti.mask[t]) ref_def[w][ti.rs[j]][t] = 1'b0;
          end
        end
      end
    end
    if (ti.group != 0) begin
      if (!group_size.exists(ti.group)) group_size[ti.group] = 0;
      group_size[ti.group]++;
    end
    recs[key_of(w, next_seq[w])] = rc;
    issue.valid[i] <= 1'b1;
    issue.inst[i]  <= to_issue(w, next_seq[w], ti);
    disp_order[w].push_back(next_seq[w]);
    next_seq[w] = (next_seq[w] + 1) % 256;
    next_index[w]++;
    if (ti.rd_en) pend_wr[w][ti.rd]++;
    inflight[w]++;
    blocking[w]++;
    lane_busy[i] = 1'b1;
    lane_warp[i] = w;
  endtask

  // Kill a warp: its instructions in flight are marked, its slot is dropped
  task automatic kill_warp(int w);
    killed[w] = 1'b1;
    ctx.warp_killed[w] <= 1'b1;
    prog[w].delete();
    foreach (recs[k]) begin
      if (recs[k].warp == w) begin
        if (!recs[k].killed && !(recs[k].ti.kind == K_GLD && recs[k].dispatched)) blocking[w]--;
        recs[k].killed = 1'b1;
      end
    end
    if (has_slot[w]) begin
      flush_job_t job;
      job.warp = w;
      job.drop = 1'b1;
      flush_jobs.push_back(job);
    end
  endtask

  // Two queued writes of one warp register row, looked up inside the write
  // queue because the ports do not show when an entry leaves it
  function automatic bit queued_twice();
    for (int a = 0; a < $size(u_mrf.wq_entry_valid); a++) begin
      for (int b = a + 1; b < $size(u_mrf.wq_entry_valid); b++) begin
        if (u_mrf.wq_entry_valid[a] && u_mrf.wq_entry_valid[b] &&
            u_mrf.wq_entry_warp[a] == u_mrf.wq_entry_warp[b] &&
            u_mrf.wq_entry_rd[a] == u_mrf.wq_entry_rd[b] &&
            u_mrf.u_wq.entry_beat_q[a] == u_mrf.u_wq.entry_beat_q[b]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // A result written straight to the MRF keeps the load cause exactly when it is
  // global-load data, so the probes count it with the loads
  longint load_cause_writes;

  task automatic check_cause(bit push, warp_t warp, seq_t seq, mrfwr_cause_e cause);
    int key;
    bit held;
    if (!push || !(cause inside {MRFWR_PARTIAL, MRFWR_UNCACHED, MRFWR_ACCUM, MRFWR_LOAD})) return;
    key = key_of(int'(warp), int'(seq));
    held = recs.exists(key) && recs[key].ti.kind == K_GLD && recs[key].held;
    if (cause == MRFWR_LOAD) load_cause_writes++;
    if (held != (cause == MRFWR_LOAD)) begin
      fail($sformatf("warp %0d seq %0d written to the MRF with cause %s", warp, seq, cause.name()));
    end
  endtask

  // Where global-load data goes at W
  longint gl_hit, gl_alloc, gl_alloc_dirty, gl_flushing, gl_no_slot, gl_direct;
  bit [RFC_ENTRIES-1:0] gl_flush_seen;
  longint gl_held_back;

  always @(posedge clk) begin
    if (rst_n && u_rfc.w_accept[U_LSU] && u_rfc.w_global_load[U_LSU] && u_rfc.w_write[U_LSU]) begin
      bit own_flush;
      bit owned;
      own_flush = 1'b0;
      owned = 1'b0;
      for (int s = 0; s < RFC_SLOTS; s++) begin
        if (u_rfc.owner_valid[s] && u_rfc.owner[s] == u_rfc.w_warp[U_LSU]) begin
          owned = 1'b1;
          if (u_rfc.flush_busy && u_rfc.flush_slot == rfc_slot_t'(s)) own_flush = 1'b1;
          if (slot.flush_valid && !slot.flush_ready && slot.flush_slot == rfc_slot_t'(s)
              && u_rfc.flush_busy && u_rfc.flush_slot != rfc_slot_t'(s)) begin
            gl_held_back++;
          end
        end
      end
      case (u_rfc.w_kind[U_LSU])
        aby_rfc_pkg::WB_HIT: gl_hit++;
        aby_rfc_pkg::WB_ALLOC: begin
          gl_alloc++;
          if (u_rfc.w_victim_valid[U_LSU] && u_rfc.w_victim_dirty[U_LSU]) gl_alloc_dirty++;
        end
        default: begin
          if (own_flush) begin
            gl_flushing++;
            gl_flush_seen[u_rfc.flush_index] = 1'b1;
          end else if (!owned) begin
            gl_no_slot++;
          end else begin
            gl_direct++;
          end
        end
      endcase
    end
  end

  // Per-cycle engine
  always @(posedge clk) begin
    if (!rst_n) begin
      issue.valid <= '0;
      wb_alu.valid <= 1'b0;
      wb_fpu.valid <= 1'b0;
      wb_div.valid <= 1'b0;
      wb_lsu.valid <= 1'b0;
      mrfwr_lsu.valid <= 1'b0;
      mrfwr_ctrl.valid <= 1'b0;
      slot.assign_valid <= 1'b0;
      slot.flush_valid <= 1'b0;
      launch.valid <= 1'b0;
      dbg.rd_req <= 1'b0;
    end else begin
      cycle++;

      // Counters
      cnt_hits += count.rfc_hits;
      cnt_misses += count.rfc_misses;
      cnt_elided += count.elided;
      cnt_reads += count.mrf_reads;
      cnt_writes += count.mrf_writes;
      cnt_conflicts += count.bank_conflicts;
      if (mrfwr_rfc0.valid && mrfwr_rfc0.beat == 0) beat0_writes++;
      if (mrfwr_rfc1.valid && mrfwr_rfc1.beat == 0) beat0_writes++;
      if (mrfwr_lsu.valid && mrfwr_lsu.ready && mrfwr_lsu.beat == 0) beat0_writes++;
      if (mrfwr_ctrl.valid && mrfwr_ctrl.ready && mrfwr_ctrl.beat == 0) beat0_writes++;
      if (queued_twice()) cover_pairs++;
      if (u_mrf.any_blocked) cover_blocked++;
      if (stat_on) begin
        int drained;
        drained = $countones(u_mrf.write_grant);
        for (int p = 0; p < n_units; p++) begin
          if (wb_valid(p) && !wb_fire(p)) stat_stalls++;
          if (wb_fire(p) && port_data_phase[p]) begin
            if (stat_results == 0) stat_first = cycle;
            stat_results++;
          end
        end
        if (drained > 0) stat_last = cycle;
        if (queued_twice()) stat_pairs++;
        if (u_mrf.any_blocked) stat_blocked++;
        stat_drained += drained;
        if (drained > stat_peak) stat_peak = drained;
      end
      // The RFC ports push on the credit of the cycle before
      check_cause(mrfwr_rfc0.valid, mrfwr_rfc0.warp, mrfwr_rfc0.seq, mrfwr_rfc0.cause);
      check_cause(mrfwr_rfc1.valid, mrfwr_rfc1.warp, mrfwr_rfc1.seq, mrfwr_rfc1.cause);
      if (mrfwr_rfc0.valid && !rfc0_credit) fail("rfc0 write raised without a credit");
      if (mrfwr_rfc1.valid && !rfc1_credit) fail("rfc1 write raised without a credit");
      rfc0_credit = mrfwr_rfc0.ready;
      rfc1_credit = mrfwr_rfc1.ready;

      // Dispatch checks
      if (exec_alu.valid && exec_alu.ready)
        check_exec(U_ALU, exec_alu.inst, exec_alu.beat, exec_alu.a, exec_alu.b, exec_alu.c);
      if (exec_fpu.valid && exec_fpu.ready)
        check_exec(U_FPU, exec_fpu.inst, exec_fpu.beat, exec_fpu.a, exec_fpu.b, exec_fpu.c);
      if (exec_div.valid && exec_div.ready)
        check_exec(U_DIV, exec_div.inst, exec_div.beat, exec_div.a, exec_div.b, exec_div.c);
      if (exec_lsu.valid && exec_lsu.ready)
        check_exec(U_LSU, exec_lsu.inst, exec_lsu.beat, exec_lsu.a, exec_lsu.b, exec_lsu.c);
      exec_alu.ready <= ($urandom % 100) < exec_ready_pct[U_ALU];
      exec_fpu.ready <= ($urandom % 100) < exec_ready_pct[U_FPU];
      exec_div.ready <= ($urandom % 100) < exec_ready_pct[U_DIV];
      exec_lsu.ready <= ($urandom % 100) < exec_ready_pct[U_LSU];

      // Write-back ports: beats, then completion through done. The RFC
      // buffers results, so done follows the last beat by a few cycles, in
      // the port's order.
      for (int p = 0; p < n_units; p++) begin
        if (done.valid[p]) begin
          if (done_wait[p].size() == 0) begin
            fail($sformatf("port %0d: done without a last beat", p));
          end else begin
            int key;
            key = done_wait[p].pop_front();
            if (done.warp[p] != warp_t'(recs[key].warp) || done.rd_en[p] != recs[key].ti.rd_en ||
                (recs[key].ti.rd_en && done.rd[p] != reg_t'(recs[key].ti.rd))) begin
              fail($sformatf("port %0d: done carries the wrong instruction", p));
            end
            complete(key);
          end
        end
        if (wb_fire(p)) begin
          int key;
          key = port_key[p];
          if (port_data_phase[p]) apply_beat(key, port_beat[p], recs[key].ti.mask);
          if (!port_data_phase[p] || port_beat[p] == BEATS - 1) begin
            drive_wb(p, 1'b0, recs[key], 0, 1'b0, 1'b0);
            done_wait[p].push_back(key);
            port_busy[p] = 1'b0;
          end else begin
            port_beat[p]++;
            port_gap[p] = (recs[key].ti.beat_gap >= 0) ? recs[key].ti.beat_gap :
                          (($urandom % 3 == 0) ? int'($urandom % 3) : 0);
            if (port_gap[p] == 0) begin
              drive_wb(p, 1'b1, recs[key], port_beat[p], 1'b1, port_beat[p] == BEATS - 1);
            end else begin
              drive_wb(p, 1'b0, recs[key], port_beat[p], 1'b1, port_beat[p] == BEATS - 1);
            end
          end
        end else if (port_busy[p] && !wb_valid(p)) begin
          if (port_gap[p] > 0) port_gap[p]--;
          if (port_gap[p] == 0) begin
            drive_wb(p, 1'b1, recs[port_key[p]], port_beat[p], 1'b1, port_beat[p] == BEATS - 1);
          end
        end
      end

      // Grouped completions start together
      foreach (group_size[g]) begin
        int members;
        bit all_due;
        members = 0;
        all_due = 1'b1;
        for (int p = 0; p < n_units; p++) begin
          foreach (done_jobs[p][i]) begin
            if (recs[done_jobs[p][i].key].ti.group == g) begin
              members++;
              if (done_jobs[p][i].due > cycle || port_busy[p]) all_due = 1'b0;
            end
          end
        end
        if (members == group_size[g] && all_due && g != gate_group) begin
          for (int p = 0; p < n_units; p++) begin
            foreach (done_jobs[p][i]) begin
              if (recs[done_jobs[p][i].key].ti.group == g) begin
                done_jobs[p][i].due = cycle + recs[done_jobs[p][i].key].ti.start_delay;
                recs[done_jobs[p][i].key].ti.group = 0;
              end
            end
          end
          group_size.delete(g);
          break;
        end
      end

      // Idle ports pick any due completion, so a port completes out of order
      for (int p = 0; p < n_units; p++) begin
        if (!port_busy[p]) begin
          int cand[$];
          cand.delete();
          foreach (done_jobs[p][i]) begin
            if (done_jobs[p][i].due <= cycle && recs[done_jobs[p][i].key].ti.group == 0)
              cand.push_back(i);
          end
          if (cand.size() > 0) begin
            int pick;
            pick = cand[$urandom%cand.size()];
            start_port(p, done_jobs[p][pick].key);
            done_jobs[p].delete(pick);
          end
        end
      end

      // Global load data through the LSU write port, then completion
      // Full means every place held or promised to the RFC ports as a credit
      if (fill_on && int'(u_mrf.wq_count) + $countones(u_mrf.u_wq.credit) == $size(u_mrf.wq_entry_valid))
        fill_cycles++;
      if (mrfwr_lsu.valid && mrfwr_lsu.ready && gld_busy) begin
        apply_beat(gld_key, gld_beat, recs[gld_key].ti.mask);
        gld_beat++;
        if (gld_beat == BEATS) begin
          job_t job;
          mrfwr_lsu.valid <= 1'b0;
          gld_busy = 1'b0;
          job.key  = gld_key;
          job.due  = cycle + 1;
          done_jobs[U_LSU].push_back(job);
        end else begin
          mrfwr_lsu.beat <= beat_t'(gld_beat);
          mrfwr_lsu.mask <= recs[gld_key].ti.mask[gld_beat*LANES+:LANES];
          for (int l = 0; l < n_lanes; l++) begin
            mrfwr_lsu.data[l] <= result_value(recs[gld_key], gld_beat * LANES + l);
          end
        end
      end
      if (!gld_busy) begin
        foreach (lsu_data_jobs[i]) begin
          if (lsu_data_jobs[i].due <= cycle) begin
            gld_busy = 1'b1;
            gld_key  = lsu_data_jobs[i].key;
            gld_beat = 0;
            lsu_data_jobs.delete(i);
            mrfwr_lsu.valid <= 1'b1;
            mrfwr_lsu.warp <= warp_t'(recs[gld_key].warp);
            mrfwr_lsu.rd <= reg_t'(recs[gld_key].ti.rd);
            mrfwr_lsu.seq <= seq_t'(recs[gld_key].seq);
            mrfwr_lsu.beat <= '0;
            mrfwr_lsu.mask <= recs[gld_key].ti.mask[LANES-1:0];
            for (int l = 0; l < n_lanes; l++) begin
              mrfwr_lsu.data[l] <= result_value(recs[gld_key], l);
            end
            break;
          end
        end
      end

      // Issue lanes
      for (int i = 0; i < ISSUE_W; i++) begin
        if (lane_busy[i] && issue.valid[i] && issue.ready[i]) begin
          lane_busy[i] = 1'b0;
          issue.valid[i] <= 1'b0;
        end
      end
      for (int i = 0; i < ISSUE_W; i++) begin
        if (!lane_busy[i] && int'($urandom % 100) < issue_pct) begin
          int cand[$];
          cand.delete();
          for (int w = 0; w < n_warps; w++) begin
            if (frozen[w] || killed[w]) continue;
            if (ISSUE_W > 1 && lane_busy[1-i] && lane_warp[1-i] == w) continue;
            if (prog[w].size() == 0 && gen_random && budget[w] > 0) begin
              prog[w].push_back(gen_burst ? burst_inst(w) : random_inst(w));
              budget[w]--;
            end
            if (prog[w].size() == 0 || is_action(prog[w][0].kind)) continue;
            if (ISSUE_W > 1 && ((unit_of(prog[w][0].kind) == U_FPU) != (i == 1))) continue;
            if (!inst_ready(w, prog[w][0])) continue;
            cand.push_back(w);
          end
          if (cand.size() > 0) issue_one(i, cand[$urandom%cand.size()]);
        end
      end

      // Slot assignment is a one-cycle pulse
      slot.assign_valid <= 1'b0;
      launch.valid <= 1'b0;
      assigned = 1'b0;

      // Scripted slot actions at the head of a warp's program
      for (int w = 0; w < n_warps; w++) begin
        if (prog[w].size() > 0 && prog[w][0].kind == K_FLUSH && !frozen[w]) begin
          void'(prog[w].pop_front());
          if (has_slot[w]) begin
            flush_job_t job;
            job.warp = w;
            job.drop = 1'b0;
            flush_jobs.push_back(job);
            frozen[w] = 1'b1;
          end
        end else if (prog[w].size() > 0 && prog[w][0].kind == K_PROMOTE && !frozen[w] && !assigned) begin
          int s;
          if (has_slot[w]) begin
            void'(prog[w].pop_front());
          end else if (free_slot_exists(s)) begin
            void'(prog[w].pop_front());
            slot.assign_valid <= 1'b1;
            slot.assign_slot  <= rfc_slot_t'(s);
            slot.assign_warp  <= warp_t'(w);
            slot_owner[s] = w;
            has_slot[w] = 1'b1;
            slot_of[w] = s;
            assigned = 1'b1;
          end
        end
      end

      // Random demotion, promotion and kills
      if (allow_churn && fl_state == 0 && flush_jobs.size() == 0 && ($urandom % 40) == 0) begin
        int w;
        w = int'($urandom % TW);
        if (has_slot[w] && !frozen[w] && !killed[w]) begin
          flush_job_t job;
          job.warp = w;
          job.drop = 1'b0;
          flush_jobs.push_back(job);
          frozen[w] = 1'b1;
        end
      end
      if (allow_churn && ($urandom % 25) == 0) begin
        int w;
        int s;
        w = int'($urandom % TW);
        if (!assigned && !has_slot[w] && !frozen[w] && !killed[w] && free_slot_exists(s)) begin
          slot.assign_valid <= 1'b1;
          slot.assign_slot  <= rfc_slot_t'(s);
          slot.assign_warp  <= warp_t'(w);
          slot_owner[s] = w;
          has_slot[w] = 1'b1;
          slot_of[w] = s;
        end
      end
      if (allow_kill && rl_state == 0 && ($urandom % 400) == 0) begin
        int w;
        w = int'($urandom % TW);
        if (!frozen[w] && !killed[w]) kill_warp(w);
      end

      // Flush engine
      case (fl_state)
        0: begin
          if (flush_jobs.size() > 0) begin
            fl_warp = flush_jobs[0].warp;
            fl_drop = flush_jobs[0].drop;
            if (fl_drop || (blocking[fl_warp] == 0 &&
                            !(lane_busy[0] && lane_warp[0] == fl_warp) &&
                            !(ISSUE_W > 1 && lane_busy[ISSUE_W-1] && lane_warp[ISSUE_W-1] == fl_warp))) begin
              void'(flush_jobs.pop_front());
              slot.flush_valid <= 1'b1;
              slot.flush_slot  <= rfc_slot_t'(slot_of[fl_warp]);
              slot.flush_drop  <= fl_drop;
              fl_state = 1;
            end
          end
        end
        1: begin
          if (slot.flush_valid && slot.flush_ready) begin
            slot.flush_valid <= 1'b0;
            fl_state = 2;
          end
        end
        default: begin
          if (flush_overlap && ov_warp < 0 && !slot.flush_done && flush_jobs.size() > 0
              && !flush_jobs[0].drop && blocking[flush_jobs[0].warp] == 0) begin
            ov_warp = flush_jobs[0].warp;
            void'(flush_jobs.pop_front());
            slot.flush_valid <= 1'b1;
            slot.flush_slot  <= rfc_slot_t'(slot_of[ov_warp]);
            slot.flush_drop  <= 1'b0;
          end
          if (slot.flush_done) begin
            if (slot.flush_done_slot != rfc_slot_t'(slot_of[fl_warp]))
              fail("flush_done for the wrong slot");
            slot_owner[slot_of[fl_warp]] = -1;
            has_slot[fl_warp] = 1'b0;
            frozen[fl_warp] = 1'b0;
            fl_state = 0;
            if (ov_warp >= 0) begin
              fl_warp = ov_warp;
              fl_drop = 1'b0;
              ov_warp = -1;
              fl_state = 1;
              if (slot.flush_valid && slot.flush_ready) begin
                slot.flush_valid <= 1'b0;
                fl_state = 2;
              end
            end
          end else if (ov_warp >= 0 && slot.flush_valid && slot.flush_ready) begin
            fail("a flush request was accepted while another flush was walking");
          end
        end
      endcase

      // Relaunch of killed warps: hidden register first, then launch
      case (rl_state)
        0: begin
          for (int w = 0; w < n_warps; w++) begin
            bit queued;
            queued = 1'b0;
            foreach (flush_jobs[i]) if (flush_jobs[i].warp == w) queued = 1'b1;
            if (killed[w] && inflight[w] == 0 && !has_slot[w] && !queued && !wq.busy[w] &&
                !(fl_state != 0 && fl_warp == w)) begin
              rl_warp  = w;
              rl_beat  = 0;
              rl_state = 1;
              reset_warp(w);
              mrfwr_ctrl.valid <= 1'b1;
              mrfwr_ctrl.warp <= warp_t'(w);
              mrfwr_ctrl.rd <= reg_t'(HIDDEN_REG);
              mrfwr_ctrl.beat <= '0;
              mrfwr_ctrl.mask <= '1;
              mrfwr_ctrl.seq <= '0;
              for (int l = 0; l < n_lanes; l++) mrfwr_ctrl.data[l] <= ref_value[w][HIDDEN_REG][l];
              break;
            end
          end
        end
        1: begin
          if (mrfwr_ctrl.valid && mrfwr_ctrl.ready) begin
            rl_beat++;
            if (rl_beat == BEATS) begin
              mrfwr_ctrl.valid <= 1'b0;
              rl_state = 2;
            end else begin
              mrfwr_ctrl.beat <= beat_t'(rl_beat);
              for (int l = 0; l < n_lanes; l++) begin
                mrfwr_ctrl.data[l] <= ref_value[rl_warp][HIDDEN_REG][rl_beat*LANES+l];
              end
            end
          end
        end
        default: begin
          launch.valid <= 1'b1;
          launch.warp  <= warp_t'(rl_warp);
          next_index[rl_warp] = 0;
          digest[rl_warp] = 0;
          wrng[rl_warp] = mix(32'(rl_warp + 1) * 32'h9e3779b9 ^ program_salt);
          ctx.warp_killed[rl_warp] <= 1'b0;
          killed[rl_warp] = 1'b0;
          rl_state = 0;
        end
      endcase
    end
  end

  // Wait until every warp has run its program and the register path is empty
  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 30) begin
      bit idle;
      @(posedge clk);
      idle = (fl_state == 0) && (flush_jobs.size() == 0) && (rl_state == 0) && (wq.busy == '0);
      for (int w = 0; w < n_warps; w++) begin
        if (inflight[w] != 0 || prog[w].size() != 0 || killed[w]) idle = 1'b0;
        if (gen_random && budget[w] > 0) idle = 1'b0;
      end
      for (int i = 0; i < ISSUE_W; i++) if (lane_busy[i]) idle = 1'b0;
      quiet = idle ? quiet + 1 : 0;
      if (cycle > 2_000_000) $fatal(1, "drain timeout");
    end
  endtask

  task automatic flush_all();
    for (int w = 0; w < n_warps; w++) begin
      if (has_slot[w]) begin
        tinst_t ti;
        ti = make_inst(K_FLUSH, -1, -1, -1, -1, '1);
        prog[w].push_back(ti);
      end
    end
    drain();
  endtask

  // Compare every defined lane of the MRF with the reference through debug reads
  task automatic check_mrf();
    int mismatches;
    mismatches = 0;
    for (int w = 0; w < n_warps; w++) begin
      for (int r = 0; r < n_regs; r++) begin
        for (int t = 0; t < n_threads; t++) begin
          if (!ref_def[w][r][t]) continue;
          dbg.sel_warp <= warp_t'(w);
          dbg.sel_reg  <= reg_t'(r);
          dbg.sel_lane <= 5'(t);
          dbg.rd_req   <= 1'b1;
          @(posedge clk);
          dbg.rd_req <= 1'b0;
          while (!dbg.rd_valid) @(posedge clk);
          if (dbg.rd_data != ref_value[w][r][t]) begin
            mismatches++;
            if (mismatches < 10) begin
              fail($sformatf(
                   "MRF warp %0d x%0d thread %0d: %08x expected %08x",
                   w,
                   r,
                   t,
                   dbg.rd_data,
                   ref_value[w][r][t]
                   ));
            end
          end
        end
      end
    end
    if (mismatches > 0) fail($sformatf("%0d MRF lanes differ from the reference", mismatches));
  endtask

  // Testbench state after a reset of the register path
  task automatic clear_tb_state();
    recs.delete();
    flush_jobs.delete();
    lsu_data_jobs.delete();
    group_size.delete();
    for (int p = 0; p < n_units; p++) begin
      done_jobs[p].delete();
      done_wait[p].delete();
      port_busy[p] = 1'b0;
    end
    rfc0_credit = 1'b0;
    rfc1_credit = 1'b0;
    for (int i = 0; i < ISSUE_W; i++) lane_busy[i] = 1'b0;
    gld_busy = 1'b0;
    fl_state = 0;
    rl_state = 0;
    flush_overlap = 1'b0;
    ov_warp = -1;
    for (int s = 0; s < RFC_SLOTS; s++) slot_owner[s] = -1;
    for (int w = 0; w < n_warps; w++) begin
      prog[w].delete();
      disp_order[w].delete();
      budget[w]   = 0;
      inflight[w] = 0;
      blocking[w] = 0;
      frozen[w]   = 1'b0;
      has_slot[w] = 1'b0;
      killed[w]   = 1'b0;
      for (int r = 0; r < n_regs; r++) pend_wr[w][r] = 0;
    end
    ctx.warp_killed = '0;
  endtask

  task automatic launch_all();
    for (int w = 0; w < n_warps; w++) killed[w] = 1'b1;
    drain();
  endtask

  task automatic run_random(int per_warp);
    for (int w = 0; w < n_warps; w++) budget[w] = per_warp;
    gen_random = 1'b1;
    drain();
    gen_random = 1'b0;
  endtask

  task automatic run_program(int w);
    while (prog[w].size() != 0 || inflight[w] != 0 || frozen[w]) @(posedge clk);
  endtask

  // Directed: all three sources in one bank
  task automatic directed_bank();
    int w;
    int regs[3];
    longint conflicts_before, reads_before;
    w = 0;
    for (int j = 0; j < n_sources; j++) regs[j] = 1 + j * NB;
    for (int j = 0; j < n_sources; j++) prog[w].push_back(make_inst(K_ALU, regs[j], 0, -1, -1, '1));
    run_program(w);
    flush_all();
    conflicts_before = cnt_conflicts;
    reads_before = cnt_reads;
    prog[w].push_back(make_inst(K_ALU, 4, regs[0], regs[1], regs[2], '1));
    run_program(w);
    drain();
    if (cnt_conflicts - conflicts_before != 3 * BEATS) begin
      fail($sformatf(
           "one-bank read counted %0d conflicts, expected %0d",
           cnt_conflicts - conflicts_before,
           3 * BEATS
           ));
    end
    if (cnt_reads - reads_before != 3) begin
      fail($sformatf("one-bank read counted %0d MRF reads, expected 3", cnt_reads - reads_before));
    end
  endtask

  // Directed: three sources in different banks return in one cycle, and the
  // FMA is offered with all three straight from the banks, taken at once or
  // refused first and then taken from the collector
  task automatic directed_forward(int ready_pct);
    int w;
    int regs[3];
    longint conflicts_before, reads_before;
    w = 0;
    for (int j = 0; j < n_sources; j++) regs[j] = 1 + j;
    for (int j = 0; j < n_sources; j++) prog[w].push_back(make_inst(K_ALU, regs[j], 0, -1, -1, '1));
    run_program(w);
    flush_all();
    conflicts_before = cnt_conflicts;
    reads_before = cnt_reads;
    exec_ready_pct[U_FPU] = ready_pct;
    prog[w].push_back(make_inst(K_FMA, 8, regs[0], regs[1], regs[2], '1));
    while (prog[w].size() != 0) @(posedge clk);
    repeat (12) @(posedge clk);
    exec_ready_pct[U_FPU] = 100;
    run_program(w);
    drain();
    exec_ready_pct[U_FPU] = 80;
    if (cnt_reads - reads_before != 3) begin
      fail($sformatf("three-bank read counted %0d MRF reads, expected 3", cnt_reads - reads_before));
    end
    if (NB >= 3 && cnt_conflicts != conflicts_before) begin
      fail($sformatf("three-bank read counted %0d conflicts, expected none",
                     cnt_conflicts - conflicts_before));
    end
  endtask

  // Dispatches of one warp by the number of bank reads of the offered beat
  // that return in the dispatch cycle
  int fwd_warp = -1;
  int fwd_banks[NB+1];

  always @(posedge clk) begin
    if (rst_n && fwd_warp >= 0) begin
      for (int u = 0; u < UNITS; u++) begin
        int h;
        int banks;
        h = int'(u_mrf.unit_holder[u]);
        banks = 0;
        if (u_mrf.unit_valid[u] && u_mrf.unit_ready[u] && u_mrf.hold_warp[h] == warp_t'(fwd_warp)) begin
          for (int b = 0; b < NB; b++) begin
            if (u_mrf.ret_valid[b] && int'(u_mrf.ret_holder[b]) == h &&
                u_mrf.ret_beat[b] == u_mrf.hold_beat[h]) begin
              banks++;
            end
          end
          fwd_banks[banks]++;
        end
      end
    end
  end

  // Directed, design review E6: the sources of one collector return from two
  // banks, and from three in the large build, in the cycle it dispatches, and
  // every one of them must reach the unit. In the small build only beat 0 is
  // enabled, because beat 0 is offered while beat 1's rows return.
  task automatic directed_forward_banks();
    int w;
    int fwd_was[NB+1];
    bit [31:0] mask;
    w = 3;
    mask = (BEATS > 1) ? 32'((64'(1) << LANES) - 1) : '1;
    for (int r = 1; r <= 3; r++) prog[w].push_back(make_inst(K_ALU, r, 0, -1, -1, '1));
    run_program(w);
    flush_all();
    for (int k = 0; k <= NB; k++) fwd_banks[k] = 0;
    exec_ready_pct[U_ALU] = 100;
    exec_ready_pct[U_FPU] = 100;
    repeat (2) @(posedge clk);
    fwd_warp = w;

    fwd_was = fwd_banks;
    prog[w].push_back(make_inst(K_ALU, 8, 1, 2, -1, mask));
    run_program(w);
    drain();
    if (fwd_banks[2] != fwd_was[2] + 1)
      fail("E6 case: the two-bank ALU instruction did not dispatch as both reads returned");

    if (NB >= 3) begin
      fwd_was = fwd_banks;
      prog[w].push_back(make_inst(K_FMA, 9, 1, 2, 3, mask));
      run_program(w);
      drain();
      if (fwd_banks[3] != fwd_was[3] + 1)
        fail("E6 case: the three-bank FMA did not dispatch as all three reads returned");
    end

    fwd_warp = -1;
    exec_ready_pct[U_ALU] = 80;
    exec_ready_pct[U_FPU] = 80;
    prog[w].push_back(make_inst(K_ALU, 10, 8, 9, -1, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    drain();
  endtask

  // Last free collector: a cycle in which every collector is held, one
  // releases and R2 offers an instruction that needs a collector
  int reuse_race;
  int reuse_next;
  int reuse_freed = -1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (reuse_freed >= 0) begin
        for (int i = 0; i < ISSUE_W; i++) begin
          if (u_mrf.accept[i] && u_mrf.accept_collector[i] &&
              int'(u_mrf.accept_holder[i]) == reuse_freed) begin
            reuse_next++;
          end
        end
        reuse_freed = -1;
      end
      if (u_mrf.hold_valid[COLLECTORS-1:0] == '1) begin
        for (int c = 0; c < COLLECTORS; c++) begin
          if (u_mrf.hold_release[c]) begin
            for (int i = 0; i < ISSUE_W; i++) begin
              if (operand.valid[i] && u_mrf.accept_collector[i]) begin
                reuse_race++;
                reuse_freed = c;
                if (operand.ready[i])
                  fail($sformatf("lane %0d took collector %0d in its release cycle", i, c));
              end
            end
          end
        end
      end
    end
  end

  // Directed, design review E5: every collector holds an FP instruction, and
  // an ALU instruction that reads the MRF waits in R2. The oldest FP
  // instruction dispatches and frees its collector, which the ALU instruction
  // must take in the next cycle and not in the release cycle.
  task automatic directed_last_collector();
    int w;
    int race_before;
    int next_before;
    w = 5;
    flush_all();
    for (int b = 0; b < BLOCKERS; b++) prog[b].push_back(make_inst(K_ALU, 7, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 10, -1, -1, -1, '1));
    drain();

    exec_ready_pct[U_FPU] = 0;
    exec_ready_pct[U_ALU] = 100;
    for (int b = 0; b < BLOCKERS; b++) prog[b].push_back(make_inst(K_FPU, 8, 7, -1, -1, '1));
    for (int b = 0; b < BLOCKERS; b++) while (prog[b].size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    if (u_mrf.hold_valid[COLLECTORS-1:0] != '1) fail("E5 case: the FP instructions do not hold every collector");

    race_before = reuse_race;
    next_before = reuse_next;
    prog[w].push_back(make_inst(K_ALU, 11, 10, -1, -1, '1));
    while (prog[w].size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    exec_ready_pct[U_FPU] = 100;
    run_program(w);
    drain();
    exec_ready_pct[U_FPU] = 80;
    exec_ready_pct[U_ALU] = 80;
    if (reuse_race == race_before)
      fail("E5 case: no collector released while R2 waited for one");
    if (reuse_next == next_before)
      fail("E5 case: the freed collector was not taken in the cycle after its release");

    prog[w].push_back(make_inst(K_ALU, 12, 11, -1, -1, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    drain();
  endtask

  // Directed: demotion with dirty entries and a load in flight to one of them
  task automatic directed_demotion(bit [31:0] load_mask);
    int w;
    tinst_t ti;
    w = 1;
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 3, 0, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 4, 0, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 5, 3, 4, -1, '1));
    ti = make_inst(K_GLD, 3, 4, -1, -1, load_mask);
    ti.latency = 80;
    prog[w].push_back(ti);
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 6, 3, 4, 5, '1));
    prog[w].push_back(make_inst(K_FPU, 7, 3, 5, -1, '1));
    run_program(w);
  endtask

  // Directed: a hit and an allocation in one slot in one cycle, where FIFO
  // order would hand the allocation the entry being hit
  task automatic directed_victim();
    int w;
    tinst_t ti;
    w = 2;
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    for (int r = 1; r <= RFC_ENTRIES; r++)
      prog[w].push_back(make_inst(K_ALU, r, r - 1, -1, -1, '1));
    run_program(w);

    // Entry 0 (x1) is next in FIFO order
    ti = make_inst(K_ALU, 1, 2, -1, -1, '1);
    ti.group = 1;
    prog[w].push_back(ti);
    ti = make_inst(K_FPU, 9, 3, -1, -1, '1);
    ti.group = 1;
    prog[w].push_back(ti);
    run_program(w);

    // Entry 2 (x3) is next. A write that hits it leaves a gap between its
    // beats in the small build, and two allocations follow in one cycle.
    ti = make_inst(K_ALU, 3, 1, -1, -1, '1);
    ti.group = 2;
    ti.beat_gap = 4;
    prog[w].push_back(ti);
    ti = make_inst(K_FPU, 11, 9, -1, -1, '1);
    ti.group = 2;
    ti.start_delay = 1;
    prog[w].push_back(ti);
    ti = make_inst(K_DIV, 12, 4, -1, -1, '1);
    ti.group = 2;
    ti.start_delay = 1;
    prog[w].push_back(ti);
    run_program(w);
    prog[w].push_back(make_inst(K_ALU, 13, 1, 9, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 14, 3, 11, 12, '1));
    prog[w].push_back(make_inst(K_ALU, 15, 2, 3, 4, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
  endtask

  // Directed, design review D2: an FMA that hits x1 waits in R2 for a
  // collector while an older shared load of its warp takes x1's entry as its
  // victim. The FMA must still read x1's value from the cycle it was matched.
  int d2_warp = -1;
  int d2_held_alloc;
  int d4_warp = -1;
  int d4_same_cycle;

  always @(posedge clk) begin
    if (rst_n && d2_warp >= 0 && wb_lsu.valid && wb_lsu.ready && wb_lsu.warp == warp_t'(d2_warp)) begin
      for (int i = 0; i < ISSUE_W; i++) begin
        if (operand.valid[i] && !operand.ready[i] && operand.inst[i].warp == warp_t'(d2_warp) &&
            operand.inst[i].uop.fma_acc) begin
          d2_held_alloc++;
        end
      end
    end
    if (rst_n && d4_warp >= 0 && wb_alu.valid && wb_alu.ready && wb_lsu.valid && wb_lsu.ready &&
        wb_alu.warp == warp_t'(d4_warp) && wb_lsu.warp == warp_t'(d4_warp) &&
        wb_alu.beat == '0 && wb_lsu.beat == '0) begin
      d4_same_cycle++;
    end
  end

  task automatic directed_held_read();
    int w;
    tinst_t ti;
    w = 5;
    flush_all();
    d2_held_alloc = 0;

    // Registers in the MRF: x7 of the four blocking warps, x10 of warp w
    for (int b = 0; b < BLOCKERS; b++) prog[b].push_back(make_inst(K_ALU, 7, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 10, -1, -1, -1, '1));
    drain();

    // x1 to x6 fill the slot, and entry 0 (x1) is next in FIFO order
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    for (int r = 1; r <= RFC_ENTRIES; r++) prog[w].push_back(make_inst(K_ALU, r, r - 1, -1, -1, '1));
    run_program(w);
    drain();

    // The load goes first, because a memory instruction takes a collector
    // too. Once the load-store unit has it, every collector is given an FP
    // instruction that cannot dispatch.
    exec_ready_pct[U_FPU] = 0;
    d2_warp = w;
    ti = make_inst(K_SLD, 9, 2, -1, -1, '1);
    ti.latency = 60;
    prog[w].push_back(ti);
    while (prog[w].size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
    for (int b = 0; b < BLOCKERS; b++) prog[b].push_back(make_inst(K_FPU, 8, 7, -1, -1, '1));
    for (int b = 0; b < BLOCKERS; b++) while (prog[b].size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);

    // The load misses at W and takes entry 0 while the FMA waits for a collector
    prog[w].push_back(make_inst(K_FMA, 12, 1, 3, 10, '1));
    while (prog[w].size() != 0) @(posedge clk);
    repeat (80) @(posedge clk);
    exec_ready_pct[U_FPU] = 100;
    run_program(w);
    drain();
    d2_warp = -1;
    exec_ready_pct[U_FPU] = 80;
    if (d2_held_alloc == 0) fail("D2 case: the load did not allocate while the FMA waited in R2");

    prog[w].push_back(make_inst(K_ALU, 13, 1, 9, 12, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    drain();
  endtask

  // Directed, design review C1: a shared load that reads nothing from the MRF
  // waits while the load-store unit refuses it. It must wait in a collector
  // or in the load-store unit's dispatch flop, so that an all-hit instruction
  // of another warp still finds a dispatch register of its lane.
  task automatic directed_refused_memory();
    int a;
    int b;
    int start;
    logic in_collector;
    a = 2;
    b = 3;
    flush_all();
    drain();

    exec_ready_pct[U_LSU] = 0;
    prog[a].push_back(make_inst(K_SLD, 9, -1, -1, -1, '1));
    while (prog[a].size() != 0) @(posedge clk);
    repeat (8) @(posedge clk);
    in_collector = 1'b0;
    for (int c = 0; c < COLLECTORS; c++) begin
      if (u_mrf.hold_valid[c] && int'(u_mrf.hold_inst[c].warp) == a
          && u_mrf.hold_inst[c].uop.unit == UNIT_LSU) begin
        in_collector = 1'b1;
      end
    end
    if (u_mrf.exec_lsu_busy && int'(u_mrf.exec_lsu_warp) == a) in_collector = 1'b1;
    for (int i = 0; i < ISSUE_W; i++) begin
      if (u_mrf.hold_valid[COLLECTORS+i] && u_mrf.hold_inst[COLLECTORS+i].uop.unit == UNIT_LSU) begin
        fail("C1 case: a refused memory instruction holds a dispatch register");
      end
    end
    if (!in_collector) fail("C1 case: the refused load holds no collector");

    start = cycle;
    prog[b].push_back(make_inst(K_ALU, 12, -1, -1, -1, '1));
    while ((prog[b].size() != 0 || inflight[b] != 0) && cycle - start < 40) @(posedge clk);
    if (inflight[b] != 0 || prog[b].size() != 0) begin
      fail("C1 case: an all-hit instruction of another warp waited for the refused load");
    end
    if (inflight[a] == 0) fail("C1 case: the load completed while the load-store unit refused it");

    exec_ready_pct[U_LSU] = 80;
    drain();
  endtask

  // Directed, design review D4: `ADDI x1, x1, 1` hits entry 0, the FIFO
  // head, in the cycle a shared load of the same warp misses and allocates.
  // The load must take another entry, or the increment is lost.
  task automatic directed_hit_alloc();
    int w;
    tinst_t ti;
    w = 4;
    d4_same_cycle = 0;
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    for (int r = 1; r <= RFC_ENTRIES; r++) prog[w].push_back(make_inst(K_ALU, r, r - 1, -1, -1, '1));
    run_program(w);
    drain();

    d4_warp = w;
    ti = make_inst(K_SLD, 11, 2, -1, -1, '1);
    ti.group = 3;
    prog[w].push_back(ti);
    ti = make_inst(K_ALU, 1, 1, -1, -1, '1);
    ti.group = 3;
    prog[w].push_back(ti);
    run_program(w);
    drain();
    d4_warp = -1;
    if (d4_same_cycle == 0) fail("D4 case: the hit and the allocation did not reach W together");

    prog[w].push_back(make_inst(K_ALU, 13, 1, 11, -1, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    drain();
  endtask

  // Directed, push stage: eight allocations (x7 to x14) in two cycles evict
  // dirty x1 to x4 and then entries just allocated, so the push stage reads
  // victims in the cycle their replacements land. Reads of the evicted
  // registers follow at once through the write queue.
  int push_land;
  int push_hit_land;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int q = 0; q < 2; q++) begin
        if (u_rfc.push_valid[q] && u_rfc.push_from_entry[q] &&
            (|u_rfc.late_port[u_rfc.push_slot[q]][u_rfc.push_entry[q]])) begin
          push_land++;
        end
      end
      for (int s = 0; s < RFC_SLOTS; s++) begin
        for (int k = 0; k < RFC_ENTRIES; k++) begin
          if (u_rfc.entry_written[s][k] && !u_rfc.entry_alloc[s][k] && (|u_rfc.late_port[s][k]))
            push_hit_land++;
        end
      end
    end
  end

  task automatic directed_push_stage();
    int w;
    int land_before;
    int hit_before;
    tinst_t ti;
    w = 6;
    flush_all();
    land_before = push_land;
    hit_before = push_hit_land;
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    for (int r = 1; r <= RFC_ENTRIES; r++) prog[w].push_back(make_inst(K_ALU, r, r - 1, -1, -1, '1));
    run_program(w);
    drain();

    for (int n = 0; n < 2; n++) begin
      ti = make_inst(K_ALU, 7 + 4 * n, 5, -1, -1, '1);
      ti.group = 6;
      prog[w].push_back(ti);
      ti = make_inst(K_FPU, 8 + 4 * n, 6, -1, -1, '1);
      ti.group = 6;
      prog[w].push_back(ti);
      ti = make_inst(K_DIV, 9 + 4 * n, 5, -1, -1, '1);
      ti.group = 6;
      prog[w].push_back(ti);
      ti = make_inst(K_SLD, 10 + 4 * n, 6, -1, -1, '1);
      ti.group = 6;
      prog[w].push_back(ti);
    end
    prog[w].push_back(make_inst(K_ALU, 15, 1, 7, -1, '1));
    prog[w].push_back(make_inst(K_FPU, 1, 2, 8, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 2, 3, 4, -1, '1));
    run_program(w);
    drain();
    if (push_land == land_before) fail("push stage: no victim was read in the cycle its replacement landed");
    if (BEATS > 1 && push_hit_land == hit_before)
      fail("push stage: no second beat hit an entry in the cycle its first beat landed");

    prog[w].push_back(make_inst(K_ALU, 3, 1, 9, -1, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    drain();
  endtask

  // Directed, design review V1: warp k is killed while its ADD waits in R2
  // for a collector and its DEAD x1 waits in R1 behind it. The dropped slot
  // goes to warp w, whose FADD, issued without a slot, then allocates x1
  // there. When the DEAD leaves R1 it must not match warp w's x1.
  int v1_warp = -1;
  int v1_reused;

  always @(posedge clk) begin
    if (rst_n && v1_warp >= 0) begin
      for (int i = 0; i < ISSUE_W; i++) begin
        issue_t held;
        held = u_rfc.u_rstage.r1_inst[i];
        if (u_rfc.r1_valid[i] && held.warp == warp_t'(v1_warp) && held.uop.dead &&
            u_rfc.owner_valid[held.slot] && u_rfc.owner[held.slot] != held.warp) begin
          for (int k = 0; k < RFC_ENTRIES; k++) begin
            if (u_rfc.valid[held.slot][k] && u_rfc.tag[held.slot][k] == held.uop.rs1) v1_reused++;
          end
        end
      end
    end
  end

  // The kill and pinned-entry cases wait on pipeline states, so each has a deadline
  string case_name;
  int case_deadline;

  always @(posedge clk) begin
    if (case_deadline != 0 && cycle > case_deadline) $fatal(1, "%s case timed out", case_name);
  end

  function automatic bit rfc_holds(int w, int r);
    for (int k = 0; k < RFC_ENTRIES; k++) begin
      if (u_rfc.owner_valid[slot_of[w]] && u_rfc.owner[slot_of[w]] == warp_t'(w) &&
          u_rfc.valid[slot_of[w]][k] && u_rfc.tag[slot_of[w]][k] == reg_t'(r)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic directed_kill_reuse();
    int k;
    int w;
    int s;
    bit held;
    tinst_t ti;

    // The small build has seven testbench warps, so the case takes the last two
    k = TW - 2;
    w = TW - 1;
    flush_all();
    case_name = "V1";
    case_deadline = cycle + 20000;
    v1_reused = 0;

    // Registers in the MRF: x7 of the four blocking warps, x1 and x3 of warp w
    for (int b = 0; b < BLOCKERS; b++) prog[b].push_back(make_inst(K_ALU, 7, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 1, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 3, -1, -1, -1, '1));
    drain();

    // Warp k holds x5 in the MRF, and x1 and x2 in the first free slot
    prog[k].push_back(make_inst(K_ALU, 5, -1, -1, -1, '1));
    run_program(k);
    drain();
    prog[k].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    prog[k].push_back(make_inst(K_ALU, 1, -1, -1, -1, '1));
    prog[k].push_back(make_inst(K_ALU, 2, 1, -1, -1, '1));
    run_program(k);
    drain();
    s = slot_of[k];

    // Warp w's FADD of x1 is dispatched without a slot and its result held back
    gate_group = 7;
    ti = make_inst(K_FPU, 1, 3, -1, -1, '1);
    ti.group = 7;
    ti.latency = 2;
    prog[w].push_back(ti);
    while (prog[w].size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);

    // Every collector holds an integer instruction that cannot dispatch
    exec_ready_pct[U_ALU] = 0;
    for (int b = 0; b < BLOCKERS; b++) prog[b].push_back(make_inst(K_ALU, 8, 7, -1, -1, '1));
    for (int b = 0; b < BLOCKERS; b++) while (prog[b].size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);

    // The ADD, which needs a collector for x5, waits in R2 and the DEAD in
    // R1 of the same lane
    v1_warp = k;
    prog[k].push_back(make_inst(K_ALU, 9, 2, 5, -1, '1));
    ti = make_inst(K_DEAD, -1, 1, -1, -1, '1);
    ti.en[0] = 1'b0;
    ti.dead_en = 3'b001;
    prog[k].push_back(ti);
    while (prog[k].size() != 0) @(posedge clk);
    repeat (10) @(posedge clk);
    held = 1'b0;
    for (int i = 0; i < ISSUE_W; i++) begin
      if (u_rfc.r2_valid[i] && u_rfc.r2_inst[i].warp == warp_t'(k) && u_rfc.r1_valid[i] &&
          u_rfc.u_rstage.r1_inst[i].warp == warp_t'(k) && u_rfc.u_rstage.r1_inst[i].uop.dead) begin
        held = 1'b1;
      end
    end
    if (!held) fail("V1 case: the ADD and the DEAD were not held in R2 and R1");

    // The kill drops the slot, warp w takes it and allocates x1 there
    kill_warp(k);
    while (has_slot[k]) @(posedge clk);
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    while (!has_slot[w]) @(posedge clk);
    if (slot_of[w] != s) fail("V1 case: the dropped slot was not the one reused");
    gate_group = 0;
    while (pend_wr[w][1] != 0) @(posedge clk);
    repeat (5) @(posedge clk);
    if (v1_reused == 0) fail("V1 case: the DEAD did not wait in R1 while the new owner held x1");

    exec_ready_pct[U_ALU] = 100;
    drain();
    v1_warp = -1;
    exec_ready_pct[U_ALU] = 80;
    if (!rfc_holds(w, 1)) fail("V1 case: the killed warp's DEAD removed the new owner's x1");

    prog[w].push_back(make_inst(K_ALU, 4, 1, -1, -1, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    drain();
    case_deadline = 0;
  endtask

  // Directed, design review H1: an eviction followed in the next cycles by
  // reads of the victim register in the same warp. The warp is relaunched
  // first, so the victim has never reached the MRF and its written bit is
  // clear. A read that R1 turns into a miss in the eviction's W cycle reaches
  // the MRF while the write sits in the RFC's output register, and it must
  // wait for that write instead of reading an unwritten zero.
  int h1_meets;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < ISSUE_W; i++) begin
        if (operand.valid[i] && operand.ready[i]) begin
          for (int j = 0; j < 3; j++) begin
            reg_t source;
            source = (j == 0) ? operand.inst[i].uop.rs1 : (j == 1) ? operand.inst[i].uop.rs2 :
                                                            operand.inst[i].uop.rs3;
            if (((j == 0) ? operand.inst[i].uop.rs1_en : (j == 1) ? operand.inst[i].uop.rs2_en :
                                                          operand.inst[i].uop.rs3_en) &&
                !operand.hit[i][j]) begin
              if ((mrfwr_rfc0.valid && mrfwr_rfc0.warp == operand.inst[i].warp &&
                   mrfwr_rfc0.rd == source &&
                   !u_mrf.u_wq.written_q[mrfwr_rfc0.warp][mrfwr_rfc0.rd][mrfwr_rfc0.beat]) ||
                  (mrfwr_rfc1.valid && mrfwr_rfc1.warp == operand.inst[i].warp &&
                   mrfwr_rfc1.rd == source &&
                   !u_mrf.u_wq.written_q[mrfwr_rfc1.warp][mrfwr_rfc1.rd][mrfwr_rfc1.beat])) begin
                h1_meets++;
              end
            end
          end
        end
      end
    end
  end

  task automatic directed_evict_read();
    int w;
    tinst_t ti;
    int saved_issue_pct;
    int saved_ready_pct[UNITS];
    w = 3;
    case_name = "H1";
    h1_meets = 0;

    // Full issue and dispatch rates keep the gap to the read exact
    saved_issue_pct = issue_pct;
    issue_pct = 100;
    for (int p = 0; p < n_units; p++) begin
      saved_ready_pct[p] = exec_ready_pct[p];
      exec_ready_pct[p] = 100;
    end
    for (int round = 0; round < 12; round++) begin
      flush_all();
      launch_all();
      case_deadline = cycle + 20000;
      prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
      for (int r = 1; r <= RFC_ENTRIES; r++) prog[w].push_back(make_inst(K_ALU, r, -1, -1, -1, '1));
      run_program(w);

      // x7 takes entry 0 from x1, and one read of x1 issues a swept number
      // of cycles later. The warp is held until then, so the read finds R1
      // and R2 empty. A read that waited in R1 before x7's W cycle would pin
      // x1, so the sweep looks for the read reaching R1 in that cycle.
      prog[w].push_back(make_inst(K_ALU, 7, -1, -1, -1, '1));
      while (prog[w].size() != 0) @(posedge clk);
      frozen[w] = 1'b1;
      prog[w].push_back(make_inst(K_ALU, -1, 1, -1, -1, '1));
      repeat (round) @(posedge clk);
      frozen[w] = 1'b0;
      run_program(w);
      drain();
    end
    issue_pct = saved_issue_pct;
    for (int p = 0; p < n_units; p++) exec_ready_pct[p] = saved_ready_pct[p];
    case_deadline = 0;
    $display("H1 case: %0d reads met their register in the RFC's write-queue register", h1_meets);
    if (h1_meets == 0) fail("H1 case: no read met its register on the way into the write queue");
  endtask

  // Directed: warp 0's write of x4 waits for its bank while warps 1 to 3
  // keep that bank busy with reads, two sources each, and their results
  // retire at once through the other banks. A second write of x4 arrives
  // after a swept number of other pushes, and the two writes must leave the
  // bank in arrival order. The gap starts past 32 pushes and steps by 16, so
  // that an arrival count wrapping at 32 or 64 would misorder the pair in at
  // least one round.
  int held_warp = -1;
  int held_reg;
  longint wq_pushes;
  longint held_first_push;
  longint held_gap;
  int held_arrivals;
  int held_retires;
  bit held_met;

  always @(posedge clk) begin
    if (rst_n) begin
      if (held_warp >= 0) begin
        for (int b = 0; b < NB; b++) begin
          for (int e = 0; e < $size(u_mrf.wq_entry_valid); e++) begin
            if (u_mrf.u_wq.head_pop[b] && u_mrf.u_wq.head_onehot[b][e] &&
                u_mrf.u_wq.entry_warp_q[e] == warp_t'(held_warp) &&
                u_mrf.u_wq.entry_rd_q[e] == reg_t'(held_reg) &&
                u_mrf.u_wq.entry_beat_q[e] == '0) begin
              held_retires++;
            end
          end
        end
        for (int k = 0; k < $size(u_mrf.u_wq.port_push); k++) begin
          if (u_mrf.u_wq.port_push[k] && u_mrf.u_wq.port_warp[k] == warp_t'(held_warp) &&
              u_mrf.u_wq.port_rd[k] == reg_t'(held_reg) && u_mrf.u_wq.port_beat[k] == '0) begin
            if (held_arrivals == 0) begin
              held_first_push = wq_pushes;
            end else if (held_retires == 0) begin
              held_gap = wq_pushes - held_first_push;
              held_met = 1'b1;
            end
            held_arrivals++;
          end
        end
      end
      wq_pushes += $countones(u_mrf.u_wq.port_push);
    end
  end

  // Reading warps: two sources in the held bank, destinations elsewhere
  int held_sources[TW][2];
  int held_dests[TW][$];
  int held_next[TW];

  task automatic feed_readers();
    for (int w = 1; w <= 3; w++) begin
      if (prog[w].size() < 2) begin
        prog[w].push_back(make_inst(K_ALU, held_dests[w][held_next[w]], held_sources[w][0],
                                    held_sources[w][1], -1, '1));
        held_next[w] = (held_next[w] + 1) % held_dests[w].size();
      end
    end
  endtask

  task automatic directed_held_write();
    int bank;
    int saved_issue_pct;
    int saved_ready_pct[UNITS];
    held_reg = 4;
    bank = held_reg % NB;
    case_name = "held write";
    saved_issue_pct = issue_pct;
    issue_pct = 100;
    for (int p = 0; p < n_units; p++) begin
      saved_ready_pct[p] = exec_ready_pct[p];
      exec_ready_pct[p] = 100;
    end
    for (int round = 0; round < 4; round++) begin
      int gap;
      int busy;
      gap = 36 + 16 * round;
      flush_all();
      launch_all();
      case_deadline = cycle + 20000;

      // Sources of the reading warps in the MRF
      for (int w = 1; w <= 3; w++) begin
        int found;
        found = 0;
        held_dests[w].delete();
        held_next[w] = 0;
        for (int r = 1; r < n_regs; r++) begin
          if ((w + r) % NB == bank) begin
            if (found < 2) held_sources[w][found] = r;
            found++;
          end else begin
            held_dests[w].push_back(r);
          end
        end
        prog[w].push_back(make_inst(K_ALU, held_sources[w][0], -1, -1, -1, '1));
        prog[w].push_back(make_inst(K_ALU, held_sources[w][1], -1, -1, -1, '1));
      end
      drain();

      // Reads hold the bank for 16 cycles before the first write issues
      held_warp = 0;
      held_arrivals = 0;
      held_retires = 0;
      held_met = 1'b0;
      busy = 0;
      while (busy < 16) begin
        @(posedge clk);
        feed_readers();
        busy = u_mrf.read_any[bank] ? busy + 1 : 0;
      end
      prog[0].push_back(make_inst(K_ALU, held_reg, -1, -1, -1, '1));

      // Second write once the gap has been pushed, unless the first has left
      while (held_retires == 0 && (held_arrivals == 0 || wq_pushes - held_first_push < gap)) begin
        @(posedge clk);
        feed_readers();
      end
      prog[0].push_back(make_inst(K_ALU, held_reg, -1, -1, -1, '1));
      while (held_retires == 0 && held_arrivals < 2) begin
        @(posedge clk);
        feed_readers();
      end

      // Reads stop and the bank takes both writes
      drain();
      $display("held write: second x%0d write after %0d pushes, first %s", held_reg, held_gap,
               held_met ? "still queued" : "gone");
      if (!held_met)
        fail($sformatf("held write: x%0d left bank %0d before a second write arrived (gap %0d)",
                       held_reg, bank, gap));
      if (held_retires != 2)
        fail($sformatf("held write: %0d writes of x%0d retired, expected 2", held_retires, held_reg));
      held_warp = -1;
      debug_read("held write", 0, held_reg, 0, ref_value[0][held_reg][0]);
      debug_read("held write", 0, held_reg, THREADS - 1, ref_value[0][held_reg][THREADS-1]);
    end
    issue_pct = saved_issue_pct;
    for (int p = 0; p < n_units; p++) exec_ready_pct[p] = saved_ready_pct[p];
    case_deadline = 0;
  endtask

  // Directed, design review V3: an FADD of x1 (partly filled, so merged
  // first), x2 and x3 pins three of the warp's six entries in R2 while four
  // results of the warp allocate in one cycle. The results are let go when
  // the FADD issues, because each spends a cycle in the RFC's input buffer. Three victims are left, so
  // one port waits until R2 has read and the pins end.
  int v3_warp = -1;
  bit v3_armed;
  int v3_wait;

  always @(posedge clk) begin
    if (rst_n && v3_warp >= 0) begin
      logic [RFC_ENTRIES-1:0] pinned;
      for (int i = 0; i < ISSUE_W; i++) begin
        if (v3_armed && issue.valid[i] && issue.ready[i] && issue.inst[i].warp == warp_t'(v3_warp) &&
            issue.inst[i].uop.unit == UNIT_FPU) begin
          gate_group = 0;
          v3_armed   = 1'b0;
        end
      end
      // The victim choice excludes the pins registered a cycle ahead
      for (int p = 0; p < n_units; p++) begin
        pinned = u_rfc.pinned[u_rfc.w_slot[p]];
        if (u_rfc.w_valid[p] && u_rfc.w_warp[p] == warp_t'(v3_warp) &&
            u_rfc.w_kind[p] == aby_rfc_pkg::WB_ALLOC && !u_rfc.w_victim_found[p] && pinned != '0) begin
          v3_wait++;
        end
      end
    end
  end

  task automatic directed_pinned_wait();
    int w;
    tinst_t ti;
    w = TW - 2;
    flush_all();
    case_name = "V3";
    case_deadline = cycle + 20000;
    v3_wait = 0;
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 1, -1, -1, -1, 32'h0000_ffff));
    for (int r = 2; r <= RFC_ENTRIES; r++) prog[w].push_back(make_inst(K_ALU, r, -1, -1, -1, '1));
    run_program(w);
    drain();

    // Four allocations, dispatched and held back until the FADD reaches R1
    gate_group = 8;
    ti = make_inst(K_ALU, 7, -1, -1, -1, '1);
    ti.group = 8;
    ti.latency = 2;
    prog[w].push_back(ti);
    ti = make_inst(K_FPU, 8, -1, -1, -1, '1);
    ti.group = 8;
    ti.latency = 2;
    prog[w].push_back(ti);
    ti = make_inst(K_DIV, 9, -1, -1, -1, '1);
    ti.group = 8;
    ti.latency = 2;
    prog[w].push_back(ti);
    ti = make_inst(K_SLD, 10, -1, -1, -1, '1);
    ti.group = 8;
    ti.latency = 2;
    prog[w].push_back(ti);
    while (prog[w].size() != 0) @(posedge clk);
    repeat (20) @(posedge clk);

    v3_warp  = w;
    v3_armed = 1'b1;
    prog[w].push_back(make_inst(K_FPU, 11, 1, 2, 3, '1));
    run_program(w);
    drain();
    v3_warp = -1;
    if (v3_wait == 0) fail("V3 case: no port waited for a victim while R2 pinned entries");

    for (int r = 1; r <= 10; r += 3) prog[w].push_back(make_inst(K_ALU, 12, r, r + 1, r + 2, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    drain();
    case_deadline = 0;
  endtask

  // Directed: entries that hold part of a register. A partial result
  // allocates and is read back under its own mask, a full-mask read merges
  // it through the write queue, and a register made dead on both sides of a
  // branch leaves without a write.
  task automatic expect_delta(string what, longint now, longint was, longint expected);
    if (now - was != expected)
      fail($sformatf("partial entries: %s moved by %0d, expected %0d", what, now - was, expected));
  endtask

  task automatic directed_partial();
    int w;
    tinst_t ti;
    longint hits, misses, reads, writes, elided;
    w = 3;
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    run_program(w);
    drain();

    hits = cnt_hits;
    writes = cnt_writes;
    prog[w].push_back(make_inst(K_ALU, 5, -1, -1, -1, 32'h0000_ffff));
    prog[w].push_back(make_inst(K_FPU, 6, 5, -1, -1, 32'h0000_00ff));
    run_program(w);
    drain();
    expect_delta("hits under the partial mask", cnt_hits, hits, 1);
    expect_delta("MRF writes of partial results", cnt_writes, writes, 0);

    hits = cnt_hits;
    misses = cnt_misses;
    reads = cnt_reads;
    writes = cnt_writes;
    prog[w].push_back(make_inst(K_ALU, 7, 5, -1, -1, '1));
    run_program(w);
    drain();
    expect_delta("hits of the merged read", cnt_hits, hits, 0);
    expect_delta("misses of the merged read", cnt_misses, misses, 1);
    expect_delta("MRF writes of the merge", cnt_writes, writes, 1);
    expect_delta("MRF reads of the merge", cnt_reads, reads, 1);

    writes = cnt_writes;
    elided = cnt_elided;
    prog[w].push_back(make_inst(K_ALU, 8, 7, -1, -1, '1));
    for (int side = 0; side < 2; side++) begin
      ti = make_inst(K_DEAD, -1, -1, -1, -1, side == 0 ? 32'h0f0f_0f0f : 32'hf0f0_f0f0);
      ti.rs[1] = 8;
      ti.dead_en = 3'b010;
      prog[w].push_back(ti);
    end
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    drain();
    expect_delta("elided writes", cnt_elided, elided, 1);
    expect_delta("MRF writes of the flush (x6, x7)", cnt_writes, writes, 2);
  endtask

  // Global-load data that the LSU returns through wb_lsu. A load is held back
  // with a long latency and released when the case wants its data at W.
  localparam int HOLD = 1_000_000;

  function automatic tinst_t held_load(int rd, bit [31:0] mask);
    tinst_t ti;
    ti = make_inst(K_GLD, rd, 0, -1, -1, mask);
    ti.held = 1;
    ti.latency = HOLD;
    return ti;
  endfunction

  function automatic int held_key(int w);
    foreach (recs[k]) begin
      if (recs[k].warp == w && recs[k].ti.kind == K_GLD && recs[k].held && recs[k].dispatched) return k;
    end
    return -1;
  endfunction

  // Issue what the warp has queued and wait until only its held load is in flight
  task automatic settle(int w);
    int start;
    start = cycle;
    while (prog[w].size() != 0 || frozen[w] || held_key(w) < 0 || inflight[w] > 1) begin
      @(posedge clk);
      if (cycle - start > 20000) $fatal(1, "held load of warp %0d never settled", w);
    end
  endtask

  task automatic release_load(int w);
    int key;
    key = held_key(w);
    foreach (done_jobs[U_LSU][i]) begin
      if (done_jobs[U_LSU][i].key == key) done_jobs[U_LSU][i].due = cycle;
    end
  endtask

  task automatic expect_count(string what, longint now, longint was, longint low);
    if (now - was < low)
      fail($sformatf("global-load writes: %s moved by %0d, expected at least %0d", what, now - was, low));
  endtask

  // Directed, design review G1: global-load data at W follows rule 1. It
  // allocates with a dirty victim, allocates under a partial mask, goes to the
  // MRF with the load cause while its slot is flushed or gone, and allocates in
  // the new slot of a warp promoted again before the data returns.
  task automatic directed_load_write();
    int w;
    int v;
    longint alloc_dirty, allocs, hits, flushing, no_slot, load_writes;
    w = 4;
    v = 5;
    flush_all();
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    for (int r = 1; r <= RFC_ENTRIES; r++) prog[w].push_back(make_inst(K_ALU, r, r - 1, -1, -1, '1));
    run_program(w);
    drain();

    alloc_dirty = gl_alloc_dirty;
    hits = gl_hit;
    load_writes = load_cause_writes;
    prog[w].push_back(held_load(9, '1));
    settle(w);
    release_load(w);
    drain();
    expect_count("allocations with a dirty victim", gl_alloc_dirty, alloc_dirty, 1);
    if (BEATS > 1) expect_count("second-beat hits", gl_hit, hits, 1);
    if (load_cause_writes != load_writes) fail("cached global-load data was also written to the MRF");
    if (!rfc_holds(w, 9)) fail("global-load data did not allocate x9");
    if (rfc_holds(w, 1)) fail("the FIFO victim x1 is still cached");
    prog[w].push_back(make_inst(K_ALU, 10, 9, -1, -1, '1));
    run_program(w);

    allocs = gl_alloc;
    prog[w].push_back(held_load(11, 32'h00ff_0f0f));
    settle(w);
    release_load(w);
    drain();
    expect_count("partial-mask allocations", gl_alloc, allocs, 1);
    if (!rfc_holds(w, 11)) fail("partial global-load data did not allocate x11");
    prog[w].push_back(make_inst(K_FPU, 12, 11, 9, -1, 32'h00ff_0f0f));
    prog[w].push_back(make_inst(K_ALU, 13, 11, -1, -1, '1));
    run_program(w);
    drain();

    // Data during the warp's flush, then for the warp without a slot. The slot
    // holds two entries, so the walker leaves queue room while it steps over
    // the empty ones, also in the small build.
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 1, 13, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 2, 12, -1, -1, '1));
    run_program(w);
    drain();
    flushing = gl_flushing;
    load_writes = load_cause_writes;
    prog[w].push_back(held_load(14, '1));
    settle(w);
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    while (!(u_rfc.flush_busy && u_rfc.owner[u_rfc.flush_slot] == warp_t'(w))) @(posedge clk);
    release_load(w);
    drain();
    expect_count("writes during the flush", gl_flushing, flushing, 1);
    expect_count("load-cause MRF writes during the flush", load_cause_writes, load_writes, 1);

    no_slot = gl_no_slot;
    load_writes = load_cause_writes;
    prog[w].push_back(held_load(15, '1));
    settle(w);
    release_load(w);
    drain();
    expect_count("writes without a slot", gl_no_slot, no_slot, 1);
    expect_count("load-cause MRF writes without a slot", load_cause_writes, load_writes, BEATS);

    // Demoted with the load in flight, its old slot taken by warp v, then promoted
    // again before the data returns
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    prog[w].push_back(held_load(8, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    settle(w);
    prog[v].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    prog[v].push_back(make_inst(K_ALU, 8, 0, -1, -1, '1));
    run_program(v);
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    settle(w);
    allocs = gl_alloc;
    release_load(w);
    drain();
    expect_count("allocations in the new slot", gl_alloc, allocs, 1);
    if (!rfc_holds(w, 8)) fail("global-load data missed the warp's new slot");
    prog[w].push_back(make_inst(K_ALU, 7, 8, 14, 15, '1));
    prog[v].push_back(make_inst(K_ALU, 7, 8, -1, -1, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    prog[v].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    run_program(v);
    drain();
  endtask

  // Directed, design review G4: a held result reaches W at every step of its
  // warp's flush. The release is swept from a few cycles before the flush
  // request to after it, so the data lands before the walker starts, at each
  // walker index and after the slot is freed. The slot holds three entries. In
  // the small build a step that writes an entry takes both queue places, so
  // there the data can land only at the three empty steps.
  task automatic directed_held_flush();
    int w;
    bit [RFC_ENTRIES-1:0] seen;
    w = 4;
    flush_all();
    gl_flush_seen = '0;
    for (int offset = -4; offset < int'(RFC_ENTRIES) + 6; offset++) begin
      prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
      for (int r = 1; r <= 3; r++) prog[w].push_back(make_inst(K_ALU, r, r + 1, -1, -1, '1));
      prog[w].push_back(held_load(9, '1));
      settle(w);
      if (offset < 0) begin
        release_load(w);
        repeat (-offset) @(posedge clk);
        prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
      end else begin
        prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
        repeat (offset) @(posedge clk);
        release_load(w);
      end
      drain();
      prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
      prog[w].push_back(make_inst(K_ALU, 10, 9, 1, 2, '1));
      prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
      run_program(w);
      drain();
    end
    seen = gl_flush_seen;
    $display("held flush: walker indices seen 0b%b", seen);
    if (BEATS == 1 && seen != '1) fail($sformatf("held results reached only walker indices 0b%b", seen));
    if (BEATS > 1 && seen[RFC_ENTRIES-1:3] != '1) fail($sformatf("held results reached only walker indices 0b%b", seen));
  endtask

  // Directed, design review G5 (small build): the first beat of a held result
  // allocates, and the warp's flush is requested before the second beat. The
  // RFC holds the request back until the second beat has hit the entry, so the
  // register is never split into two MRF writes.
  int flush_refused;

  always @(posedge clk) begin
    if (rst_n && slot.flush_valid && !slot.flush_ready) flush_refused++;
  end

  task automatic directed_held_beats_flush();
    int w;
    int key;
    int refused;
    longint hits, flushing, no_slot, direct;
    w = 4;
    if (BEATS == 1) return;
    flush_all();
    for (int gap = 4; gap <= 40; gap += 36) begin
      tinst_t ti;
      prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
      for (int r = 1; r <= 4; r++) prog[w].push_back(make_inst(K_ALU, r, r + 2, -1, -1, '1));
      ti = held_load(9, '1);
      ti.beat_gap = gap;
      prog[w].push_back(ti);
      settle(w);
      key = held_key(w);
      hits = gl_hit;
      flushing = gl_flushing;
      no_slot = gl_no_slot;
      direct = gl_direct;
      refused = flush_refused;
      release_load(w);
      while (!(port_busy[U_LSU] && port_key[U_LSU] == key && port_beat[U_LSU] == 1)) @(posedge clk);
      prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
      drain();
      expect_count("second-beat hits before the flush", gl_hit, hits, 1);
      if (gl_flushing != flushing || gl_no_slot != no_slot || gl_direct != direct)
        fail($sformatf("held result with a beat gap of %0d was written to the MRF", gap));
      if (gap > 10) expect_count("cycles the flush request was held back", flush_refused, refused, gap / 2);
      prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
      prog[w].push_back(make_inst(K_ALU, 10, 9, 3, -1, '1));
      prog[w].push_back(make_inst(K_FPU, 11, 9, 10, -1, '1));
      prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
      run_program(w);
      drain();
    end
  endtask

  // Directed, design review G4: warp v's slot is being flushed when warp w
  // asks for its own flush, which the RFC holds back, and w's held result
  // reaches W in that wait. It must land in w's slot as an ordinary held
  // result, and w's flush must then write it back for the read that follows.
  task automatic directed_held_flush_overlap();
    int v;
    int w;
    int start;
    longint held_before;
    v = 3;
    w = 4;
    flush_all();
    prog[v].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    for (int r = 1; r <= RFC_ENTRIES; r++) prog[v].push_back(make_inst(K_ALU, r, r + 1, -1, -1, '1));
    run_program(v);
    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    for (int r = 1; r <= 3; r++) prog[w].push_back(make_inst(K_ALU, r, r + 1, -1, -1, '1));
    prog[w].push_back(held_load(9, '1));
    settle(w);

    held_before = gl_held_back;
    flush_overlap = 1'b1;
    prog[v].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    start = cycle;
    while (!(u_rfc.flush_busy && u_rfc.flush_slot == rfc_slot_t'(slot_of[v]))) begin
      @(posedge clk);
      if (cycle - start > 2000) $fatal(1, "G4 overlap case: the flush of warp %0d never started", v);
    end
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    while (!(slot.flush_valid && slot.flush_slot == rfc_slot_t'(slot_of[w]))) @(posedge clk);
    release_load(w);
    drain();
    flush_overlap = 1'b0;
    if (gl_held_back == held_before) begin
      fail("G4 case: the held result did not reach W while its warp's flush request was held back");
    end

    prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    prog[w].push_back(make_inst(K_ALU, 10, 9, 1, 2, '1));
    prog[w].push_back(make_inst(K_FLUSH, -1, -1, -1, -1, '1));
    run_program(w);
    drain();
    check_mrf();
  endtask

  // Two results a cycle under bypass, every unit ready. We report the
  // write-back stalls and the rate at which the write queue drains.
  task automatic run_burst(string phase, int per_warp, int src_pct, int regs, bit same_bank);
    int window;
    burst_src_pct = src_pct;
    burst_regs = regs;
    burst_same_bank = same_bank;
    for (int w = 0; w < n_warps; w++) burst_rd[w] = 0;
    stat_results = 0;
    stat_drained = 0;
    stat_stalls = 0;
    stat_peak = 0;
    stat_pairs = 0;
    stat_blocked = 0;
    stat_first = cycle;
    stat_last = cycle;
    issue_pct = 100;
    for (int p = 0; p < n_units; p++) exec_ready_pct[p] = 100;
    stat_on   = 1'b1;
    gen_burst = 1'b1;

    // The same-bank stream runs two warps with the same bank mapping, so that
    // their reads and writes meet on one bank and the queue stays at most
    // half full, where reads go first
    for (int w = 0; w < n_warps; w++) begin
      budget[w] = (!same_bank || (w % NB == 0 && w < (burst_fill ? n_warps : 2 * NB))) ? per_warp : 0;
    end
    gen_random = 1'b1;
    drain();
    gen_random = 1'b0;
    gen_burst = 1'b0;
    stat_on = 1'b0;
    issue_pct = 85;
    for (int p = 0; p < n_units; p++) exec_ready_pct[p] = 80;
    window = stat_last - stat_first + 1;
    $display(
      "%s: %0d result beats in %0d cycles (%0.2f a cycle), %0d beats drained (%0.2f a cycle, %0d at most), %0d write-back stall cycles, %0d cycles with a register queued twice, %0d with a read waiting on the queue",
      phase, stat_results, window, real'(stat_results) / window, stat_drained,
      real'(stat_drained) / window, stat_peak, stat_stalls, stat_pairs, stat_blocked);
    if (stat_drained != stat_results)
      fail($sformatf("%s: %0d result beats but %0d drained", phase, stat_results, stat_drained));

    // Writes spread over the banks must not hold up the write-back ports for
    // more than 5% of the cycles, and in the large build writes alone must
    // leave faster than one a cycle. The same-bank stream must queue a
    // register twice and make reads wait.
    if (!same_bank && stat_stalls * 20 > longint'(window))
      fail($sformatf("%s: write-back ports stalled %0d of %0d cycles", phase, stat_stalls, window));
    if (src_pct == 0 && ISSUE_W > 1 && stat_drained <= longint'(window))
      fail($sformatf("%s: the write queue drained no more than one write a cycle", phase));
    if (same_bank && !burst_fill && (stat_pairs == 0 || stat_blocked == 0))
      fail($sformatf("%s: no register was queued twice or no read waited on the queue", phase));
  endtask

  // Design review G10: W refuses wb_lsu while a result on it finds no queue
  // room or victim. The queue drains by bank grants alone, so a run of
  // refused cycles longer than LSU_REFUSE_BOUND is a fault.
  localparam int LSU_REFUSE_BOUND = 64;
  longint lsu_offered;
  longint lsu_refused;
  int lsu_refuse_run;
  int lsu_refuse_longest;

  always @(posedge clk) begin
    if (!rst_n || !(wb_lsu.valid && !wb_lsu.ready)) begin
      lsu_refuse_run = 0;
    end else begin
      lsu_refused++;
      lsu_refuse_run++;
      if (lsu_refuse_run > lsu_refuse_longest) lsu_refuse_longest = lsu_refuse_run;
      if (lsu_refuse_run == LSU_REFUSE_BOUND + 1) begin
        fail($sformatf("W refused wb_lsu for more than %0d cycles", LSU_REFUSE_BOUND));
      end
    end
    if (rst_n && wb_lsu.valid) lsu_offered++;
  end

  task automatic report_counters(string phase);
    $display("%s: rfc hits %0d misses %0d elided %0d mrf reads %0d writes %0d conflicts %0d",
             phase, cnt_hits, cnt_misses, cnt_elided, cnt_reads, cnt_writes, cnt_conflicts);
    $display("%s: wb_lsu refused in %0d of %0d offered cycles, longest run %0d", phase,
             lsu_refused, lsu_offered, lsu_refuse_longest);
    if (cnt_hits + cnt_misses != exp_sources) begin
      fail($sformatf(
           "%s: hits + misses = %0d, enabled sources issued = %0d",
           phase,
           cnt_hits + cnt_misses,
           exp_sources
           ));
    end
    if (cnt_writes != beat0_writes) begin
      fail($sformatf(
           "%s: MRF writes %0d, warp register writes enqueued %0d", phase, cnt_writes, beat0_writes
           ));
    end
    if (cnt_reads > cnt_misses) fail($sformatf("%s: more MRF reads than RFC misses", phase));
    if (cnt_elided > dead_hints) fail($sformatf("%s: more elided writes than DEAD hints", phase));
  endtask

  task automatic clear_counters();
    lsu_offered = 0;
    lsu_refused = 0;
    lsu_refuse_longest = 0;
    cnt_hits = 0;
    cnt_misses = 0;
    cnt_elided = 0;
    cnt_reads = 0;
    cnt_writes = 0;
    cnt_conflicts = 0;
    exp_sources = 0;
    beat0_writes = 0;
    dead_hints = 0;
  endtask

  // One-edge resets under traffic. Each waits for its own kind of work in
  // flight at a falling edge and pulls rst_n low there, so that the next
  // rising edge is the only one that sees it.
  localparam int R_GRANT = 0;
  localparam int R_PUSH = 1;
  localparam int R_READ = 2;
  localparam int R_WRITE_BACK = 3;
  localparam int R_FLUSH = 4;
  localparam int R_ALL = 5;

  function automatic string pulse_name(int kind);
    case (kind)
      R_GRANT: return "a write-queue grant";
      R_PUSH: return "a write-queue push";
      R_READ: return "an MRF read";
      R_WRITE_BACK: return "an RFC write-back";
      R_FLUSH: return "a slot flush";
      default: return "a grant, a read and a write-back";
    endcase
  endfunction

  function automatic bit pulse_due(int kind);
    bit grant;
    bit push;
    bit read;
    bit write_back;
    grant = u_rfc.wr_valid != '0;
    push = u_rfc.push_valid != '0 || (mrfwr_lsu.valid && mrfwr_lsu.ready);
    read = u_mrf.read_grant != '0 || u_mrf.ret_valid != '0;
    write_back = u_rfc.w_accept != '0;
    case (kind)
      R_GRANT: return grant;
      R_PUSH: return push;
      R_READ: return read;
      R_WRITE_BACK: return write_back;
      R_FLUSH: return u_rfc.flush_busy;
      default: return grant && read && write_back;
    endcase
  endfunction

  // Register path state in the first cycle after a reset
  task automatic check_reset_state(string what);
    if (u_rfc.owner_valid != '0 || u_rfc.valid != '0 || u_rfc.pending != '0 || u_rfc.flush_busy ||
        u_rfc.push_valid != '0)
      fail($sformatf("%s: RFC not at its reset state", what));
    if (u_mrf.hold_valid != '0 || u_mrf.wq_count != '0 || u_mrf.wq_entry_valid != '0 ||
        u_mrf.written != '0 || wq.busy != '0)
      fail($sformatf("%s: MRF not at its reset state", what));
    if (done.valid != '0 || operand.valid != '0 || slot.flush_done || dbg.rd_valid)
      fail($sformatf("%s: register path outputs valid after the reset", what));
    if (exec_alu.valid || exec_fpu.valid || exec_div.valid || exec_lsu.valid)
      fail($sformatf("%s: a unit offered a beat after the reset", what));
  endtask

  task automatic debug_read(string what, int w, int r, int t, bit [31:0] expected);
    int wait_cycles;
    dbg.sel_warp <= warp_t'(w);
    dbg.sel_reg  <= reg_t'(r);
    dbg.sel_lane <= 5'(t);
    dbg.rd_req   <= 1'b1;
    @(posedge clk);
    dbg.rd_req <= 1'b0;
    wait_cycles = 0;
    while (!dbg.rd_valid && wait_cycles < 200) begin
      @(posedge clk);
      wait_cycles++;
    end
    if (!dbg.rd_valid) fail($sformatf("%s: debug read of warp %0d x%0d not answered", what, w, r));
    else if (dbg.rd_data != expected)
      fail($sformatf("%s: warp %0d x%0d thread %0d read %08x expected %08x", what, w, r, t,
                     dbg.rd_data, expected));
  endtask

  // Reset for exactly one rising edge once the chosen work is in flight, then
  // a debug read and a control write presented in the first cycle after it
  task automatic pulse_reset(int kind);
    string what;
    int waited;
    int w;
    int r;
    int t;
    int write_warp;
    int write_lane;
    lane_data_t data;
    what = $sformatf("reset at %s", pulse_name(kind));
    repeat (20 + $urandom % 1500) @(posedge clk);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
    end while (!pulse_due(kind) && waited < 20_000);
    if (!pulse_due(kind)) fail($sformatf("%s: no such cycle in %0d cycles", what, waited));
    gen_random  = 1'b0;
    allow_churn = 1'b0;
    $display("%s: rst_n low at the edge after cycle %0d", what, cycle);
    rst_n = 1'b0;
    @(posedge clk);
    clear_tb_state();
    rst_n <= 1'b1;

    // First cycle after the reset
    @(negedge clk);
    check_reset_state(what);
    w = int'($urandom % TW);
    r = 1 + int'($urandom % (NREG - 1));
    t = int'($urandom % THREADS);
    write_warp = (w + 1) % TW;
    write_lane = int'($urandom % LANES);
    for (int l = 0; l < n_lanes; l++) data[l] = mix(32'(cycle * 977 + l));
    dbg.sel_warp = warp_t'(w);
    dbg.sel_reg = reg_t'(r);
    dbg.sel_lane = 5'(t);
    dbg.rd_req = 1'b1;
    mrfwr_ctrl.warp = warp_t'(write_warp);
    mrfwr_ctrl.rd = reg_t'(r);
    mrfwr_ctrl.beat = '0;
    mrfwr_ctrl.mask = '1;
    mrfwr_ctrl.seq = '0;
    mrfwr_ctrl.data = data;
    mrfwr_ctrl.valid = 1'b1;
    #1;
    if (!mrfwr_ctrl.ready) fail($sformatf("%s: control write refused in the first cycle", what));
    @(posedge clk);
    mrfwr_ctrl.valid <= 1'b0;
    dbg.rd_req <= 1'b0;
    for (int l = 0; l < n_lanes; l++) begin
      ref_value[write_warp][r][l] = data[l];
      ref_def[write_warp][r][l] = 1'b1;
    end

    // A register reads as zero after the reset, and the control write lands
    waited = 0;
    while (!dbg.rd_valid && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    if (!dbg.rd_valid) fail($sformatf("%s: first-cycle debug read not answered", what));
    else if (dbg.rd_data != '0)
      fail($sformatf("%s: warp %0d x%0d thread %0d read %08x after the reset", what, w, r, t,
                     dbg.rd_data));
    debug_read(what, write_warp, r, write_lane, data[write_lane]);
  endtask

  int unsigned digest_cache[TW];
  longint reads_cache, writes_cache;
  int per_warp;

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    program_salt = mix(32'(seed));
    per_warp = 400;
    issue_pct = 85;
    if ($test$plusargs("long")) per_warp = 3000;
    flush_overlap = 1'b0;
    ov_warp = -1;

    ctx.kparam = '0;
    ctx.kparam.rows_per_warp = 7'(ROWS_PER_WARP);
    ctx.kernel_start = 1'b0;
    ctx.kernel_active = 1'b1;
    ctx.warp_valid = '0;
    ctx.warp_cta = '0;
    ctx.warp_index = '0;
    ctx.cta_id = '0;
    ctx.cta_smem_base = '0;
    ctx.kill_valid = 1'b0;
    ctx.kill_cta = '0;
    ctx.warp_killed = '0;
    ctx.rfc_bypass = 1'b0;
    ctx.active_limit = '0;
    ctx.halt_req = 1'b0;
    issue.valid = '0;
    issue.inst = '0;
    dbg.rd_req = 1'b0;
    dbg.sel_warp = '0;
    dbg.sel_reg = '0;
    dbg.sel_lane = '0;
    for (int p = 0; p < n_units; p++) exec_ready_pct[p] = 80;
    for (int s = 0; s < RFC_SLOTS; s++) slot_owner[s] = -1;
    for (int w = 0; w < n_warps; w++) begin
      slot_of[w]  = 0;
      has_slot[w] = 1'b0;
      next_seq[w] = int'($urandom % 256);
    end
    clear_counters();

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Directed cases
    launch_all();
    directed_bank();
    directed_forward(100);
    directed_forward(0);
    directed_forward_banks();
    directed_last_collector();
    directed_refused_memory();
    directed_demotion('1);
    directed_demotion(32'h00ff_0f0f);
    directed_victim();
    directed_partial();
    directed_hit_alloc();
    directed_held_read();
    directed_push_stage();
    directed_kill_reuse();
    directed_pinned_wait();
    directed_load_write();
    directed_held_flush();
    directed_held_beats_flush();
    directed_held_flush_overlap();
    directed_evict_read();
    directed_held_write();
    flush_all();
    check_mrf();
    report_counters("directed");

    // Random stream with the cache, slot churn and no kills
    clear_counters();
    launch_all();
    allow_churn = 1'b1;
    for (int w = 0; w < n_warps; w++) prog[w].push_back(make_inst(K_PROMOTE, -1, -1, -1, -1, '1));
    run_random(per_warp);
    allow_churn = 1'b0;
    flush_all();
    check_mrf();
    report_counters("cache");
    for (int w = 0; w < n_warps; w++) digest_cache[w] = digest[w];
    reads_cache  = cnt_reads;
    writes_cache = cnt_writes;

    // The same stream with the cache bypassed
    clear_counters();
    ctx.rfc_bypass = 1'b1;
    launch_all();
    allow_churn = 1'b1;
    run_random(per_warp);
    allow_churn = 1'b0;
    flush_all();
    check_mrf();
    report_counters("bypass");
    for (int w = 0; w < n_warps; w++) begin
      if (digest[w] != digest_cache[w])
        fail($sformatf("warp %0d read different values with bypass", w));
    end
    if (cnt_hits != 0) fail("RFC hits counted under bypass");
    $display("MRF reads cache %0d bypass %0d, writes cache %0d bypass %0d", reads_cache, cnt_reads,
             writes_cache, cnt_writes);
    ctx.rfc_bypass = 1'b0;

    // Two results a cycle under bypass: writes only, writes with reads, and
    // writes to one register per warp under reads of the same banks, some of
    // them reading the register just written
    clear_counters();
    ctx.rfc_bypass = 1'b1;
    launch_all();
    run_burst("burst writes", 200, 0, NREG - 1, 1'b0);
    run_burst("burst mixed", 200, 50, NREG - 1, 1'b0);
    run_burst("burst order", 800, 100, 1, 1'b1);

    // The same stream with the LSU and control ports filling the queue
    fill_warp = 2 * NB + 1;
    fill_reg = NB;
    fill_on = 1'b1;
    burst_fill = 1'b1;
    run_burst("burst full", 400, 100, 1, 1'b1);
    burst_fill = 1'b0;
    fill_on = 1'b0;
    $display("burst full: %0d fill pushes, %0d cycles with every write-queue place held or promised",
             fill_pushes, fill_cycles);
    if (fill_cycles == 0) fail("the write queue never filled");
    check_mrf();
    report_counters("burst");
    ctx.rfc_bypass = 1'b0;

    // Random stream with kills and relaunches
    clear_counters();
    launch_all();
    allow_churn = 1'b1;
    allow_kill = 1'b1;
    exec_ready_pct[U_ALU] = 60;
    exec_ready_pct[U_LSU] = 50;
    run_random(per_warp);
    allow_kill  = 1'b0;
    allow_churn = 1'b0;
    drain();
    flush_all();
    check_mrf();
    report_counters("kill");

    // Reset in the middle of traffic, then traffic right after it
    clear_counters();
    allow_churn = 1'b1;
    for (int w = 0; w < n_warps; w++) budget[w] = per_warp;
    gen_random = 1'b1;
    repeat (1500 + $urandom % 500) @(posedge clk);
    gen_random  = 1'b0;
    allow_churn = 1'b0;
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    clear_tb_state();
    clear_counters();
    rst_n <= 1'b1;
    launch_all();
    allow_churn = 1'b1;
    run_random(per_warp / 2);
    allow_churn = 1'b0;
    flush_all();
    check_mrf();
    report_counters("reset");

    // Resets of one edge at chosen points of the traffic, each followed by a
    // whole run. The last two run with the cache bypassed.
    for (int n = 0; n < 8; n++) begin
      int kind;
      kind = (n < 6) ? n : (n == 6) ? R_GRANT : R_ALL;
      clear_counters();
      ctx.rfc_bypass = n >= 6;
      launch_all();
      allow_churn = 1'b1;
      for (int w = 0; w < n_warps; w++) budget[w] = per_warp;
      gen_random = 1'b1;
      pulse_reset(kind);
      clear_counters();
      launch_all();
      allow_churn = 1'b1;
      run_random(per_warp / 4);
      allow_churn = 1'b0;
      flush_all();
      check_mrf();
      report_counters($sformatf("pulse %0d", n));
    end
    ctx.rfc_bypass = 1'b0;

    $display("cycles with a register queued twice %0d, with a read waiting on the queue %0d",
             cover_pairs, cover_blocked);
    $display("global-load data at W: %0d allocations (%0d with a dirty victim), %0d hits, %0d during a flush, %0d without a slot, %0d other direct, %0d load-cause MRF writes",
             gl_alloc, gl_alloc_dirty, gl_hit, gl_flushing, gl_no_slot, gl_direct, load_cause_writes);
    if (wq.busy != '0) fail("write queue busy at the end");
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS regpath (%0d lanes, %0d warps, %0d cycles)", LANES, TW, cycle);
    $finish;
  end

endmodule
