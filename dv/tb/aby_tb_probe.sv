// Issue-slot, FP-slot and control-latency probes, bound into aby_sm. The
// testbench keeps its own view of every resident warp from the unit
// interfaces (scoreboard from issue and completion, long-latency marks from
// the load-store unit, unresolved control and address checks that hold a
// memory or control head), and each idle
// slot is charged to the state of the warp that was nearest to issuing.
module aby_tb_probe
  import aby_pkg::*;
  import aby_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  aby_issue_if issue,
  aby_ibuf_if ibuf,
  aby_simt_if simt,
  aby_lsu_sched_if lsu,
  aby_done_if done,
  aby_exec_if exec_alu,
  aby_exec_if exec_fpu,
  aby_exec_if exec_div,
  aby_exec_if exec_lsu,
  aby_ctx_if ctx
);

  // Idle reasons, nearest to issue first
  typedef enum int {
    IDLE_FPU_BUSY,
    IDLE_LSU_BUSY,
    IDLE_DIV_BUSY,
    IDLE_COLLECT,
    IDLE_NOT_PICKED,
    IDLE_SHORT,
    IDLE_CONTROL,
    IDLE_CHECK,
    IDLE_EMPTY,
    IDLE_OTHER_CLASS,
    IDLE_PROMOTION,
    IDLE_LONG,
    IDLE_BARRIER,
    IDLE_NO_WARP,
    IDLE_OTHER_ISSUED
  } idle_e;
  localparam int REASONS = 15;
  localparam string REASON_NAME[REASONS] = '{
      "fp_busy",
      "lsu_busy",
      "div_busy",
      "collect",
      "not_picked",
      "short",
      "control",
      "check",
      "empty",
      "other_class",
      "promotion",
      "long",
      "barrier",
      "no_warp",
      "other_issued"
  };

  // Which instructions a slot takes
  typedef enum int {
    CLASS_ANY,
    CLASS_INT,
    CLASS_FP
  } class_e;

  localparam int LATENCY_BINS = 10;
  localparam int LATENCY_EDGE[LATENCY_BINS] = '{1, 2, 3, 4, 6, 8, 12, 16, 32, 64};

  logic [WARPS-1:0][REGS-1:0] busy;
  logic [WARPS-1:0][REGS-1:0] long_mark;
  logic [WARPS-1:0] ctrl_wait;
  int checks_out[WARPS];

  longint slot_used[ISSUE_W];
  longint slot_idle[ISSUE_W][REASONS];
  longint fp_used;
  longint fp_idle[REASONS];
  longint fp_stall;
  longint fp_stall_longest;
  longint fp_stall_longest_end;
  int fp_stall_limit;

  logic [WARPS-1:0] ctrl_open;
  longint ctrl_cycle[WARPS];
  longint cycle;
  longint latency_count;
  longint latency_sum;
  longint latency_max;
  longint latency_hist[LATENCY_BINS + 1];
  longint barrier_count;
  longint barrier_sum;

  function automatic bit is_fp(input uop_t uop);
    return uop.unit == UNIT_FPU;
  endfunction

  function automatic bit in_class(input uop_t uop, input class_e kind);
    case (kind)
      CLASS_INT: return !is_fp(uop);
      CLASS_FP: return is_fp(uop);
      default: return 1'b1;
    endcase
  endfunction

  function automatic class_e slot_class(input int slot);
    if (ISSUE_W == 1) return CLASS_ANY;
    return slot == 1 ? CLASS_FP : CLASS_INT;
  endfunction

  // Waits of a head on the scoreboard: 0 none, 1 short, 2 long
  function automatic int head_wait(input int w, input uop_t uop);
    int wait_kind;
    wait_kind = 0;
    if (uop.rs1_en && busy[w][uop.rs1]) wait_kind = long_mark[w][uop.rs1] ? 2 : 1;
    if (uop.rs2_en && busy[w][uop.rs2] && wait_kind < 2) wait_kind = long_mark[w][uop.rs2] ? 2 : 1;
    if (uop.rs3_en && busy[w][uop.rs3] && wait_kind < 2) wait_kind = long_mark[w][uop.rs3] ? 2 : 1;
    if (uop.rd_en && busy[w][uop.rd] && wait_kind < 2) wait_kind = long_mark[w][uop.rd] ? 2 : 1;
    return wait_kind;
  endfunction

  // The reason an idle slot of one class is charged to, from every resident warp
  function automatic idle_e warp_reason(input class_e kind);
    idle_e best;
    best = IDLE_NO_WARP;
    for (int w = 0; w < WARPS; w++) begin
      idle_e reason;
      if (!ctx.warp_valid[w] || ctx.warp_killed[w]) continue;
      if (!ibuf.active[w]) begin
        if (simt.bar_wait[w] || long_mark[w] != '0) continue;
        reason = IDLE_PROMOTION;
      end else if (simt.bar_wait[w]) begin
        reason = IDLE_BARRIER;
      end else if (ctrl_wait[w]) begin
        reason = IDLE_CONTROL;
      end else if (checks_out[w] > 0 && ibuf.head_valid[w]
                   && (ibuf.head[w].unit == UNIT_LSU || ibuf.head[w].is_ctrl)) begin
        reason = IDLE_CHECK;
      end else if (!ibuf.head_valid[w]) begin
        reason = IDLE_EMPTY;
      end else if (!in_class(ibuf.head[w], kind)) begin
        reason = IDLE_OTHER_CLASS;
      end else begin
        case (head_wait(w, ibuf.head[w]))
          0: reason = IDLE_NOT_PICKED;
          1: reason = IDLE_SHORT;
          default: reason = IDLE_LONG;
        endcase
      end
      if (reason < best) best = reason;
    end
    return best;
  endfunction

  // FP work that could issue now. A warp with an address check out is left
  // out, because its FP head may be waiting for that check by design.
  function automatic bit fp_wanted();
    if (issue.valid[ISSUE_W-1] && !issue.ready[ISSUE_W-1] && is_fp(issue.inst[ISSUE_W-1].uop)
        && checks_out[issue.inst[ISSUE_W-1].warp] == 0)
      return 1'b1;
    for (int w = 0; w < WARPS; w++) begin
      if (!ctx.warp_valid[w] || ctx.warp_killed[w] || !ibuf.active[w]) continue;
      if (simt.bar_wait[w] || ctrl_wait[w] || checks_out[w] > 0 || !ibuf.head_valid[w]) continue;
      if (is_fp(ibuf.head[w]) && head_wait(w, ibuf.head[w]) == 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Bound on the longest FP stall, from +fp_stall_max=N (none by default)
  initial begin
    if (!$value$plusargs("fp_stall_max=%d", fp_stall_limit)) fp_stall_limit = 0;
  end

  // A slot that holds an instruction which is not taken is charged to the unit that stalls
  function automatic idle_e held_reason();
    if (exec_fpu.valid && !exec_fpu.ready) return IDLE_FPU_BUSY;
    if (exec_lsu.valid && !exec_lsu.ready) return IDLE_LSU_BUSY;
    if (exec_div.valid && !exec_div.ready) return IDLE_DIV_BUSY;
    return IDLE_COLLECT;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      long_mark <= '0;
      ctrl_wait <= '0;
      ctrl_open <= '0;
      for (int w = 0; w < WARPS; w++) checks_out[w] <= 0;
      for (int s = 0; s < ISSUE_W; s++) begin
        slot_used[s] <= 0;
        for (int r = 0; r < REASONS; r++) slot_idle[s][r] <= 0;
      end
      fp_used <= 0;
      for (int r = 0; r < REASONS; r++) fp_idle[r] <= 0;
      fp_stall <= 0;
      fp_stall_longest <= 0;
      fp_stall_longest_end <= 0;
      cycle <= 0;
      latency_count <= 0;
      latency_sum <= 0;
      latency_max <= 0;
      for (int b = 0; b <= LATENCY_BINS; b++) latency_hist[b] <= 0;
      barrier_count <= 0;
      barrier_sum <= 0;
    end else begin
      logic [WARPS-1:0][REGS-1:0] busy_next;
      logic [WARPS-1:0][REGS-1:0] long_next;
      logic [WARPS-1:0] ctrl_next;
      bit fp_issued;
      bit other_issued;
      int fp_slot;
      int waiting;
      int barriers;
      int ended;
      longint gaps;
      longint widest;
      longint binned[LATENCY_BINS + 1];
      busy_next = busy;
      long_next = long_mark;
      ctrl_next = ctrl_wait;
      fp_issued = 0;
      other_issued = 0;
      fp_slot = ISSUE_W - 1;
      waiting = 0;
      barriers = 0;
      ended = 0;
      gaps = 0;
      widest = latency_max;
      foreach (binned[b]) binned[b] = 0;
      cycle <= cycle + 1;

      // idle reasons of this cycle, from the state before its events
      for (int s = 0; s < ISSUE_W; s++) begin
        if (issue.valid[s] && issue.ready[s]) begin
          slot_used[s] <= slot_used[s] + 1;
          if (is_fp(issue.inst[s].uop)) fp_issued = 1;
          else other_issued = 1;
        end else if (issue.valid[s]) begin
          slot_idle[s][held_reason()] <= slot_idle[s][held_reason()] + 1;
        end else begin
          slot_idle[s][warp_reason(slot_class(s))] <= slot_idle[s][warp_reason(slot_class(s))] + 1;
        end
      end
      if (fp_issued) begin
        fp_used <= fp_used + 1;
      end else if (issue.valid[fp_slot] && !issue.ready[fp_slot]) begin
        fp_idle[held_reason()] <= fp_idle[held_reason()] + 1;
      end else if (other_issued && ISSUE_W == 1) begin
        fp_idle[IDLE_OTHER_ISSUED] <= fp_idle[IDLE_OTHER_ISSUED] + 1;
      end else begin
        fp_idle[warp_reason(CLASS_FP)] <= fp_idle[warp_reason(CLASS_FP)] + 1;
      end

      // consecutive cycles without an FP issue while FP work is ready
      if (!fp_issued && fp_wanted()) begin
        fp_stall <= fp_stall + 1;
        if (fp_stall + 1 > fp_stall_longest) begin
          fp_stall_longest <= fp_stall + 1;
          fp_stall_longest_end <= cycle;
        end
      end else begin
        fp_stall <= 0;
      end

      // completions and long-latency marks
      for (int p = 0; p < $bits(done.valid); p++) begin
        if (done.valid[p] && done.rd_en[p]) begin
          busy_next[done.warp[p]][done.rd[p]] = 1'b0;
          long_next[done.warp[p]][done.rd[p]] = 1'b0;
        end
      end
      if (lsu.mark_valid) long_next[lsu.mark_warp][lsu.mark_rd] = 1'b1;
      if (lsu.check_valid && checks_out[lsu.check_warp] > 0)
        checks_out[lsu.check_warp] <= checks_out[lsu.check_warp] - 1;
      if (simt.resolve_valid) ctrl_next[simt.resolve_warp] = 1'b0;
      if (simt.exit_valid) ctrl_next[simt.exit_warp] = 1'b0;

      // issue, and control latency from a control instruction to its warp's next issue
      for (int s = 0; s < ISSUE_W; s++) begin
        if (issue.valid[s] && issue.ready[s]) begin
          automatic warp_t w = issue.inst[s].warp;
          automatic uop_t uop = issue.inst[s].uop;
          if (ctrl_open[w]) begin
            automatic longint gap = cycle - ctrl_cycle[w];
            automatic int bin = LATENCY_BINS;
            for (int b = LATENCY_BINS - 1; b >= 0; b--) if (gap <= LATENCY_EDGE[b]) bin = b;
            ended++;
            gaps += gap;
            if (gap > widest) widest = gap;
            binned[bin]++;
            ctrl_open[w] <= 1'b0;
          end
          if (uop.rd_en) begin
            busy_next[w][uop.rd] = 1'b1;
            long_next[w][uop.rd] = 1'b0;
          end
          if (uop.is_ctrl) begin
            ctrl_next[w] = 1'b1;
            if (uop.unit == UNIT_ALU && uop.op == ALU_BAR) begin
              barriers++;
            end else if (!(uop.unit == UNIT_ALU && uop.op == ALU_EXIT)) begin
              ctrl_open[w]  <= 1'b1;
              ctrl_cycle[w] <= cycle;
            end
          end
          if (uop.is_mem) checks_out[w] <= checks_out[w] + 1 -
              int'(lsu.check_valid && lsu.check_warp == w && checks_out[w] > 0);
        end
      end

      // a warp that is not resident, or killed, keeps nothing
      for (int w = 0; w < WARPS; w++) begin
        if (!ctx.warp_valid[w] || ctx.warp_killed[w]) begin
          busy_next[w] = '0;
          long_next[w] = '0;
          ctrl_next[w] = 1'b0;
          checks_out[w] <= 0;
          ctrl_open[w] <= 1'b0;
        end
        if (simt.bar_wait[w]) waiting++;
      end
      latency_count <= latency_count + ended;
      latency_sum <= latency_sum + gaps;
      latency_max <= widest;
      foreach (binned[b]) latency_hist[b] <= latency_hist[b] + binned[b];
      barrier_sum <= barrier_sum + waiting;
      barrier_count <= barrier_count + barriers;
      busy <= busy_next;
      long_mark <= long_next;
      ctrl_wait <= ctrl_next;
    end
  end

  // One line a table, name=value pairs, parsed by the measurement script
  function automatic void report();
    string line;
    for (int s = 0; s < ISSUE_W; s++) begin
      line = $sformatf("probe: issue slot %0d used=%0d", s, slot_used[s]);
      for (int r = 0; r < REASONS; r++)
        if (REASON_NAME[r] != "other_issued") line = {line, $sformatf(" %s=%0d", REASON_NAME[r], slot_idle[s][r])};
      $display("%s", line);
    end
    line = $sformatf("probe: fp slot used=%0d", fp_used);
    for (int r = 0; r < REASONS; r++) line = {line, $sformatf(" %s=%0d", REASON_NAME[r], fp_idle[r])};
    $display("%s", line);
    line = $sformatf("probe: control count=%0d sum=%0d max=%0d", latency_count, latency_sum, latency_max);
    for (int b = 0; b < LATENCY_BINS; b++) line = {line, $sformatf(" le%0d=%0d", LATENCY_EDGE[b], latency_hist[b])};
    line = {line, $sformatf(" gt%0d=%0d", LATENCY_EDGE[LATENCY_BINS-1], latency_hist[LATENCY_BINS])};
    $display("%s", line);
    $display("probe: barrier count=%0d warp_cycles=%0d", barrier_count, barrier_sum);
    $display("probe: fp stall longest=%0d limit=%0d ending at cycle %0d", fp_stall_longest,
             fp_stall_limit, fp_stall_longest_end);
    if (fp_stall_limit > 0 && fp_stall_longest > longint'(fp_stall_limit))
      tb_error($sformatf(
          "FP issue stopped for %0d cycles with FP work ready, more than %0d (cycles %0d to %0d)",
          fp_stall_longest, fp_stall_limit, fp_stall_longest_end - fp_stall_longest + 1,
          fp_stall_longest_end));
  endfunction

endmodule

bind aby_sm aby_tb_probe u_tb_probe (
  .clk     (clk),
  .rst_n   (rst_n),
  .issue   (issue),
  .ibuf    (ibuf),
  .simt    (simt_sched),
  .lsu     (lsu_sched),
  .done    (done),
  .exec_alu(exec_alu),
  .exec_fpu(exec_fpu),
  .exec_div(exec_div),
  .exec_lsu(exec_lsu),
  .ctx     (ctx)
);
