// Testbench's own event counts from the unit interfaces and the host port, compared with the
// SM's counters at the end of every test
module aby_tb_counts
  import aby_pkg::*;
  import aby_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic s_axil_arvalid,
  input logic s_axil_arready,
  input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  aby_issue_if issue,
  aby_operand_if operand,
  aby_dmem_if dmem,
  aby_ibuf_if ibuf,
  aby_simt_if simt,
  aby_ctx_if ctx
);

  longint count[COUNTERS];
  longint at_read[COUNTERS];
  longint stores_at_read;
  longint fma_issued;
  longint fp_issued;
  longint l1_requests;
  longint l1_stores;

  // Warps leaving the active pool, seen on the scheduler's active vector to fetch: to pending,
  // to pending while a halt drains, and to exiting on an exit or a kill
  logic [WARPS-1:0] active_q;
  logic [WARPS-1:0] ending_q;
  logic [WARPS-1:0] halt_caught_q;
  longint left_active;
  longint left_halting;
  longint left_ending;

  function automatic bit is_fma(input uop_t uop);
    return uop.unit == UNIT_FPU && uop.rs3_en && uop.op inside {FPU_FMADD, FPU_FMSUB, FPU_FNMSUB,
                                                                FPU_FNMADD};
  endfunction

  // The RAM wrappers have no reset, and at a reset edge their counting processes run in any
  // order with this one. So the RAM counts are cleared at the falling edge after every edge in
  // reset, which also drops the RAM accesses of a one-edge reset that the SM's counters never see.
  logic reset_edge;
  always_ff @(posedge clk) reset_edge <= !rst_n;
  always @(negedge clk) if (reset_edge) aby_tb_count_pkg::clear();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int n = 0; n < COUNTERS; n++) count[n] <= 0;
      fma_issued <= 0;
      fp_issued <= 0;
      l1_requests <= 0;
      l1_stores <= 0;
      active_q <= '0;
      ending_q <= '0;
      halt_caught_q <= '0;
      left_active <= 0;
      left_halting <= 0;
      left_ending <= 0;
    end else begin
      int used;
      int hits;
      int misses;
      used   = 0;
      hits   = 0;
      misses = 0;

      // issue slots
      for (int i = 0; i < ISSUE_W; i++) begin
        if (issue.valid[i] && issue.ready[i]) begin
          used++;
          if (issue.inst[i].uop.unit == UNIT_FPU) fp_issued <= fp_issued + 1;
          if (is_fma(issue.inst[i].uop)) fma_issued <= fma_issued + 1;
        end
      end

      // sources looked up in the RFC at R
      for (int i = 0; i < ISSUE_W; i++) begin
        if (operand.valid[i] && operand.ready[i]) begin
          if (operand.inst[i].uop.rs1_en) begin
            if (operand.hit[i][0]) hits++;
            else misses++;
          end
          if (operand.inst[i].uop.rs2_en) begin
            if (operand.hit[i][1]) hits++;
            else misses++;
          end
          if (operand.inst[i].uop.rs3_en) begin
            if (operand.hit[i][2]) hits++;
            else misses++;
          end
        end
      end

      count[CNT_CYCLES]     <= count[CNT_CYCLES] + 1;
      count[CNT_ISSUE_USED] <= count[CNT_ISSUE_USED] + used;
      count[CNT_ISSUE_IDLE] <= count[CNT_ISSUE_IDLE] + (ISSUE_W - used);
      count[CNT_RFC_HITS]   <= count[CNT_RFC_HITS] + hits;
      count[CNT_RFC_MISSES] <= count[CNT_RFC_MISSES] + misses;

      // L1: a load or atomic line request is a hit unless the L1 reports its miss. A store line
      // request hits or misses by whether the line is present, which the interface does not show.
      if (dmem.req_valid && dmem.req_ready && dmem.req_kind inside {DMEM_LOAD, DMEM_ATOMIC})
        l1_requests <= l1_requests + 1;
      if (dmem.req_valid && dmem.req_ready && dmem.req_kind == DMEM_STORE)
        l1_stores <= l1_stores + 1;
      if (dmem.miss_valid) count[CNT_L1_MISSES] <= count[CNT_L1_MISSES] + 1;
      count[CNT_L1_HITS] <= l1_requests - count[CNT_L1_MISSES];

      // pool exits
      begin
        int to_pending;
        int to_halt;
        int to_end;
        logic [WARPS-1:0] issued;
        to_pending = 0;
        to_halt = 0;
        to_end = 0;
        issued = '0;
        for (int i = 0; i < ISSUE_W; i++)
          if (issue.valid[i] && issue.ready[i]) issued[issue.inst[i].warp] = 1'b1;
        for (int w = 0; w < WARPS; w++) begin
          ending_q[w] <= (simt.exit_valid && simt.exit_warp == warp_t'(w)) ||
                         (ctx.kill_valid && ctx.warp_cta[w] == ctx.kill_cta);
          if (active_q[w] && !ibuf.active[w]) begin
            if (ending_q[w]) to_end++;
            else if (ctx.halt_req || halt_caught_q[w]) to_halt++;
            else to_pending++;
          end
          // The flush of a withdrawn halt request can move a warp to pending after halt_req
          // has fallen, so a warp active under a request counts as halted until it issues.
          if (ctx.halt_req && ibuf.active[w]) halt_caught_q[w] <= 1'b1;
          else if (issued[w] || !ibuf.active[w]) halt_caught_q[w] <= 1'b0;
        end
        active_q <= ibuf.active;
        left_active <= left_active + to_pending;
        left_halting <= left_halting + to_halt;
        left_ending <= left_ending + to_end;
      end
    end
  end

  // Snapshot at the host's read of each low word
  always_ff @(posedge clk) begin
    if (rst_n && s_axil_arvalid && s_axil_arready && s_axil_araddr >= REG_CNT_BASE &&
        s_axil_araddr < REG_CNT_BASE + 12'(8 * COUNTERS) && s_axil_araddr[2] == 1'b0) begin
      at_read[(s_axil_araddr-REG_CNT_BASE)>>3] <= count[(s_axil_araddr-REG_CNT_BASE)>>3];
      stores_at_read <= l1_stores;
    end
  end

  function automatic void expect_count(input string name, input longint seen, input longint expected,
                                       input longint slack);
    if (seen < expected - slack || seen > expected + slack)
      tb_error($sformatf("counter %s reads %0d, the testbench counted %0d", name, seen, expected));
  endfunction

  function automatic void expect_range(input string name, input longint seen, input longint low,
                                       input longint high);
    if (seen < low || seen > high)
      tb_error($sformatf("counter %s reads %0d, the testbench expects %0d to %0d", name, seen, low,
                         high));
  endfunction

  // Load and atomic line requests that hit and missed in the L1, stores left out
  function automatic void l1_loads(output longint hits, output longint misses);
    misses = count[CNT_L1_MISSES];
    hits = l1_requests - misses;
  endfunction

  // The SM is idle while the host reads the counters, so only cycles and idle slots still move
  // and are compared with the count at the low-word read, give or take the read's own cycles.
  // An MRF read or write is one warp register in one bank access, which enables between one
  // and THREADS of the MRF's RAM instances, one per lane.
  function automatic void compare(input longint sm[COUNTERS], input int bypass);
    longint macro_reads;
    longint macro_writes;
    longint smem_issued;
    longint smem_retired;
    macro_reads  = aby_tb_count_pkg::mrf_macro_reads;
    macro_writes = aby_tb_count_pkg::mrf_macro_writes;
    expect_count("cycles", sm[CNT_CYCLES], at_read[CNT_CYCLES], 4);
    expect_count("issue slots used", sm[CNT_ISSUE_USED], at_read[CNT_ISSUE_USED], 0);
    expect_count("issue slots idle", sm[CNT_ISSUE_IDLE], at_read[CNT_ISSUE_IDLE], 4 * ISSUE_W);
    expect_count("RFC read hits", sm[CNT_RFC_HITS], at_read[CNT_RFC_HITS], 0);
    expect_count("RFC read misses", sm[CNT_RFC_MISSES], at_read[CNT_RFC_MISSES], 0);
    expect_range("MRF reads", sm[CNT_MRF_READS], (macro_reads + THREADS - 1) / THREADS,
                 at_read[CNT_RFC_MISSES]);
    expect_range("MRF reads against RAM reads", macro_reads, sm[CNT_MRF_READS],
                 THREADS * sm[CNT_MRF_READS]);
    expect_range("MRF writes against RAM writes", macro_writes, sm[CNT_MRF_WRITES],
                 THREADS * sm[CNT_MRF_WRITES]);
    expect_range("L1 hits", sm[CNT_L1_HITS], at_read[CNT_L1_HITS],
                 at_read[CNT_L1_HITS] + stores_at_read);
    expect_range("L1 misses", sm[CNT_L1_MISSES], at_read[CNT_L1_MISSES],
                 at_read[CNT_L1_MISSES] + stores_at_read);
    expect_count("L1 hits and misses", sm[CNT_L1_HITS] + sm[CNT_L1_MISSES],
                 at_read[CNT_L1_HITS] + at_read[CNT_L1_MISSES] + stores_at_read, 0);
    expect_count("FMA issues", sm[CNT_FMA_ISSUE], fma_issued, 0);

    // Shared-memory replays from the model's addresses and the bank rule. A killed CTA may
    // leave issued accesses undone, so without kills the two bounds meet.
    tb_smem_replays(SMEM_BANKS, smem_issued, smem_retired);
    expect_range("shared-memory replays", sm[CNT_SMEM_REPLAYS], smem_retired, smem_issued);

    // Every warp that left the active pool for the pending pool was demoted. A demotion that
    // a halt drains or that an exit or a kill cuts short leaves it otherwise.
    expect_range("demotions", sm[CNT_DEMOTIONS], left_active,
                 left_active + left_halting + left_ending);

    // An entry may hold only some threads of its register, so a DEAD can elide it while other
    // threads stay live. Each register of an issued DEAD allows at most one elided write.
    expect_range("elided writes", sm[CNT_ELIDED], 0, tb_dead_hints());
    if (bypass != 0) begin
      expect_count("RFC read hits under bypass", sm[CNT_RFC_HITS], 0, 0);
      expect_count("elided writes under bypass", sm[CNT_ELIDED], 0, 0);
    end
    $display("counters tb: issue used %0d idle %0d, rfc hits %0d misses %0d, l1 load hits %0d misses %0d stores %0d",
             at_read[CNT_ISSUE_USED], at_read[CNT_ISSUE_IDLE], at_read[CNT_RFC_HITS],
             at_read[CNT_RFC_MISSES], at_read[CNT_L1_HITS], at_read[CNT_L1_MISSES],
             stores_at_read);
    $display("counters tb: mrf ram reads %0d writes %0d, fp issued %0d, fma issued %0d", macro_reads,
             macro_writes, fp_issued, fma_issued);
    $display("counters tb: smem replays %0d to %0d, demotions %0d to %0d", smem_retired, smem_issued,
             left_active, left_active + left_halting + left_ending);
    $display("counters tb: registers dead in every lane %0d, registers of issued DEADs %0d",
             tb_dead_registers(), tb_dead_hints());
  endfunction

endmodule

bind aby_sm aby_tb_counts u_tb_counts (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_axil_arvalid(s_axil_arvalid),
  .s_axil_arready(s_axil_arready),
  .s_axil_araddr (s_axil_araddr),
  .issue         (issue),
  .operand       (operand),
  .dmem          (dmem),
  .ibuf          (ibuf),
  .simt          (simt_sched),
  .ctx           (ctx)
);
