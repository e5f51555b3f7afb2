// Top-level testbench: aby_sm with the L2 model, the host driver and the bound monitor
module tb_aby_sm;
  import aby_pkg::*;
  import aby_tb_pkg::*;

  `include "aby_tb_harness.svh"

  // Cycle count and watchdog
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle > max_cycles) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      tb_report_outstanding();
      $fatal(1, "watchdog");
    end
    if (tb_errors() > 30) $fatal(1, "too many errors");
    if (cycle % 20000 == 0 && cycle > 0) tb_progress();
  end

  // No AXI transfer is started or accepted while reset is asserted. The SM's valids are flops
  // with a synchronous reset, so they are checked from the edge after the first one in reset.
  assert property (@(posedge clk) !rst_n |=> !arvalid && !awvalid && !wvalid)
  else tb_error("AXI request during reset");
  assert property (@(posedge clk) !rst_n |-> !(s_awvalid && s_awready) && !(s_arvalid && s_arready) &&
                                            !(s_wvalid && s_wready))
  else tb_error("AXI4-Lite transfer accepted during reset");

  string case_name;
  string build_name;

  // The host offers a read and a write during reset, which must not be taken
  task automatic apply_reset();
    rst_n <= 0;
    @(posedge clk);
    u_host.arvalid <= 1;
    u_host.araddr  <= REG_ID;
    u_host.awvalid <= 1;
    u_host.awaddr  <= REG_IRQ_ENABLE;
    u_host.wvalid  <= 1;
    u_host.wdata   <= '0;
    repeat (5 + $urandom_range(0, 15)) @(posedge clk);
    u_host.arvalid <= 0;
    u_host.awvalid <= 0;
    u_host.wvalid <= 0;
    rst_n <= 1;
  endtask

  // ID and BUILD read in the first cycle after reset
  task automatic check_identity();
    logic [31:0] value;
    u_host.read_ok(REG_ID, value);
    if (value != 32'h4142_5931) tb_error($sformatf("ID reads 0x%08x", value));
    u_host.read_ok(REG_BUILD, value);
    if (value[7:0] != 8'(LANES) || value[15:8] != 8'(WARPS) || value[23:16] != 8'(CTAS) ||
        value[27:24] != 4'(ISSUE_W))
      tb_error($sformatf("BUILD reads 0x%08x", value));
  endtask

  task automatic wait_idle(input int queued_below);
    logic [31:0] status;
    forever begin
      u_host.read_ok(REG_STATUS, status);
      if (queued_below > 0 && int'(status[4:2]) < queued_below) break;
      if (queued_below == 0 && !status[1] && status[4:2] == 0) break;
      repeat (50) @(posedge clk);
    end
  endtask

  task automatic launch_all(input int launches, output int accepted);
    accepted = 0;
    for (int i = 0; i < launches; i++) begin
      int pc, arg, gx, gy, gz, cx, cy, cz, regs, smem, base, limit, expect_result;
      logic [31:0] status;
      logic [ 1:0] resp;
      tb_case_launch(i, pc, arg, gx, gy, gz, cx, cy, cz, regs, smem, base, limit, expect_result);
      forever begin
        u_host.write_ok(REG_K_PC, pc);
        u_host.write_ok(REG_K_ARG, arg);
        u_host.write_ok(REG_K_GRID_X, gx);
        u_host.write_ok(REG_K_GRID_Y, gy);
        u_host.write_ok(REG_K_GRID_Z, gz);
        u_host.write_ok(REG_K_CTA_X, cx);
        u_host.write_ok(REG_K_CTA_Y, cy);
        u_host.write_ok(REG_K_CTA_Z, cz);
        u_host.write_ok(REG_K_REGS, regs);
        u_host.write_ok(REG_K_SMEM, smem);
        u_host.write_ok(REG_K_GLOB_BASE, base);
        u_host.write_ok(REG_K_GLOB_LIMIT, limit);
        // A refused launch may also answer SLVERR, so only the status register decides
        tb_launch_pending(i);
        u_host.write(REG_K_LAUNCH, 1, resp);
        u_host.read_ok(REG_K_LAUNCH_STATUS, status);
        if (status[3:0] == LAUNCH_OK && resp != 2'b00)
          tb_error($sformatf("launch %0d accepted but the K_LAUNCH write answered %0d", i, resp));
        tb_launch_result(i, int'(status[3:0] == LAUNCH_OK));
        if (status[3:0] == LAUNCH_QUEUE_FULL && expect_result != LAUNCH_QUEUE_FULL) begin
          wait_idle(4);
          continue;
        end
        break;
      end
      if (int'(status[3:0]) != expect_result) begin
        tb_error($sformatf("launch %0d: status %0d, expected %0d", i, status[3:0], expect_result));
      end
      if (status[3:0] == LAUNCH_OK) accepted++;
    end
  endtask

  // Debug halt: stop the SM, compare each running warp's PC, masks and registers, resume
  task automatic debug_session();
    logic [31:0] value;
    logic [31:0] pc;
    logic [31:0] active;
    logic [ 1:0] resp;
    int lanes[3];
    longint requested;
    requested = cycle;
    u_host.write_ok(REG_CTRL, 1);
    do u_host.read_ok(REG_STATUS, value); while (!value[0]);
    $display("debug: halt requested at cycle %0d, halted by cycle %0d", requested, cycle);
    aby_tb_count_pkg::debug_halted = 1;
    for (int w = 0; w < WARPS; w++) begin
      if (tb_debug_warp(w) == 0) continue;
      u_host.write_ok(REG_DBG_SEL, w);
      u_host.read_ok(REG_DBG_PC, pc);
      u_host.read_ok(REG_DBG_ACTIVE, active);
      u_host.read_ok(REG_DBG_LIVE, value);
      tb_debug_check_warp(w, int'(pc), int'(active), int'(value));
      lanes = '{0, $urandom_range(1, 30), 31};
      for (int r = 0; r < tb_debug_regs(); r++) begin
        foreach (lanes[i]) begin
          u_host.write_ok(REG_DBG_SEL, 32'(w) | 32'(r) << 8 | 32'(lanes[i]) << 16);
          u_host.read_ok(REG_DBG_DATA, value);
          tb_debug_check_reg(w, r, lanes[i], int'(value));
        end
      end
    end
    u_host.write_ok(REG_CTRL, 0);
    aby_tb_count_pkg::debug_halted = 0;
    $display("debug: resumed at cycle %0d", cycle);
    u_host.read(REG_DBG_PC, value, resp);
    if (resp != 2'b10) tb_error("DBG_PC read after resuming did not answer SLVERR");
  endtask

  // The first halt comes halt_at cycles after the launches, or at the first CTA kill
  task automatic debug_halts(input int halts, input int halt_at, input int halt_every,
                             input bit on_kill);
    for (int h = 0; h < halts; h++) begin
      if (h == 0 && on_kill) while (tb_kills() == 0) @(posedge clk);
      else repeat (h == 0 ? halt_at : halt_every) @(posedge clk);
      debug_session();
    end
    $display("debug: %0d halts done", halts);
  endtask

  // Host write handshakes, for the withdrawal log
  longint launch_cycle;
  longint ctrl_cycle;
  always_ff @(posedge clk) begin
    if (s_awvalid && s_awready && s_awaddr == REG_K_LAUNCH) launch_cycle <= cycle;
    if (s_awvalid && s_awready && s_awaddr == REG_CTRL) ctrl_cycle <= cycle;
  end

  // Halt requests withdrawn without waiting for HALTED
  task automatic withdrawn_halts(input int count, input int first, input int step,
                                 input int after_min, input int after_max);
    int before_halted;
    before_halted = 0;
    for (int n = 0; n < count; n++) begin
      int after;
      longint set_cycle;
      logic [31:0] status;
      string order;
      after = after_min + n % (after_max - after_min + 1);
      while (cycle + 1 < launch_cycle + longint'(first) + longint'(n) * longint'(step))
        @(posedge clk);
      u_host.write_ok(REG_CTRL, 1);
      set_cycle = ctrl_cycle;
      repeat (after) @(posedge clk);
      u_host.write_ok(REG_CTRL, 0);

      // IRQ_STATUS.HALTED tells whether the drain ended before the withdrawal
      u_host.read_ok(REG_IRQ_STATUS, status);
      if (status[2]) begin
        u_host.write_ok(REG_IRQ_STATUS, 32'h4);
        order = "after";
      end else begin
        before_halted++;
        order = "before";
      end
      $display("debug: withdrawal %0d set at cycle %0d (launch + %0d), withdrawn at cycle %0d (set + %0d), %s HALTED",
               n, set_cycle, set_cycle - launch_cycle, ctrl_cycle, ctrl_cycle - set_cycle, order);
    end
    $display("debug: %0d withdrawals, %0d of them before HALTED", count, before_halted);
    if (count > 0 && before_halted == 0) tb_error("no halt request was withdrawn before HALTED");
  endtask

  // Load data that hits in the L1 while its warp holds an RFC slot is written to the RFC, so
  // only a miss may write the MRF, once. A case that asks for this check must load one line
  // per instruction, because a load split over two lines writes the MRF once per line.
  function automatic void check_load_writes(input int hits_min);
    longint hits;
    longint misses;
    longint beats;
    u_dut.u_tb_counts.l1_loads(hits, misses);
    beats = u_dut.u_mrf.u_tb_mrf_probe.load_beats();
    $display("probe: l1 load hits %0d misses %0d, mrf load write beats %0d of %0d", hits, misses,
             beats, BEATS);
    if (hits < longint'(hits_min))
      tb_error($sformatf("%0d L1 load hits, the case needs at least %0d", hits, hits_min));
    if (beats > misses * BEATS)
      tb_error($sformatf("%0d MRF write beats of load data for %0d L1 load misses", beats, misses));
  endfunction

  initial begin
    string cfg;
    string elf;
    int seed;
    int launches;
    int accepted;
    int active_limit;
    int rfc_bypass;
    int expect_fault;
    int expect_fault_lane;
    int reset_at;
    int halts;
    int halt_at;
    int halt_every;
    int withdraws;
    int withdraw_at;
    int withdraw_step;
    int withdraw_after_min;
    int withdraw_after_max;
    string withdraw_after;
    int load_hits_min;
    logic [31:0] value;
    logic [31:0] fault_pc;
    logic [31:0] fault_where;
    logic [63:0] counter[COUNTERS];
    longint sm_count[COUNTERS];

    rst_n = 0;
    max_cycles = 0;
    seed = 1;
    reset_at = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("reset_at=%d", reset_at));
    halts = 0;
    halt_at = 500;
    halt_every = 2000;
    void'($value$plusargs("halts=%d", halts));
    void'($value$plusargs("halt_at=%d", halt_at));
    void'($value$plusargs("halt_every=%d", halt_every));
    withdraws = 0;
    withdraw_at = 40;
    withdraw_step = 40;
    withdraw_after_min = 0;
    withdraw_after_max = 5;
    void'($value$plusargs("withdraws=%d", withdraws));
    void'($value$plusargs("withdraw_at=%d", withdraw_at));
    void'($value$plusargs("withdraw_step=%d", withdraw_step));
    if ($value$plusargs("withdraw_after=%s", withdraw_after) &&
        $sscanf(withdraw_after, "%d:%d", withdraw_after_min, withdraw_after_max) != 2)
      $fatal(1, "+withdraw_after=%s is not LOW:HIGH", withdraw_after);
    if (withdraw_after_min < 0 || withdraw_after_max < withdraw_after_min)
      $fatal(1, "+withdraw_after=%0d:%0d is not a range", withdraw_after_min, withdraw_after_max);
    void'($urandom(seed));
    if (!$value$plusargs("case=%s", cfg) || !$value$plusargs("elf=%s", elf))
      $fatal(1, "usage: +case=<cfg> +elf=<program>");
    if (!$value$plusargs("name=%s", case_name)) case_name = cfg;
    build_name = LANES == 32 ? "large" : "small";
    launches   = tb_case_load(cfg, elf);
    if (launches < 0) $fatal(1, "case %s does not load", cfg);
    tb_case_config(active_limit, rfc_bypass, max_cycles, expect_fault, expect_fault_lane);
    void'($value$plusargs("max_cycles=%d", max_cycles));
    // measurement runs set these per run on top of the case file
    void'($value$plusargs("active_limit=%d", active_limit));
    void'($value$plusargs("rfc_bypass=%d", rfc_bypass));
    if (active_limit == 0) active_limit = int'(aby_cfg_pkg::ACTIVE_DEFAULT);

    apply_reset();

    // Reset in mid-traffic: launch, wait until reads are outstanding, reset, then start over
    if (reset_at > 0) begin
      check_identity();
      launch_all(launches, accepted);
      repeat (reset_at) @(posedge clk);
      for (int i = 0; i < 20000 && u_l2.outstanding_reads() < L1_MSHRS; i++) @(posedge clk);
      $display("reset with %0d reads outstanding", u_l2.outstanding_reads());
      apply_reset();
      if (tb_case_load(cfg, elf) < 0) $fatal(1, "case %s does not reload", cfg);
    end

    check_identity();
    u_host.write_ok(REG_ACTIVE_LIMIT, active_limit);
    if (rfc_bypass > 0) u_host.write_ok(REG_CONFIG, 1);
    u_host.write_ok(REG_IRQ_ENABLE, 32'hF);
    launch_all(launches, accepted);
    if (withdraws > 0) withdrawn_halts(withdraws, withdraw_at, withdraw_step, withdraw_after_min,
                                       withdraw_after_max);
    if (halts > 0) debug_halts(halts, halt_at, halt_every, $test$plusargs("halt_on_kill"));
    wait_idle(0);

    // Completion, interrupt and fault record
    u_host.read_ok(REG_K_DONE, value);
    if (int'(value[15:0]) != accepted)
      tb_error($sformatf("K_DONE count %0d, %0d kernels accepted", value[15:0], accepted));
    // FAULTED describes the last completed kernel, so it is checked on single-kernel cases
    if (accepted == 1 && value[16] != (expect_fault != 0))
      tb_error($sformatf("K_DONE faulted bit %0d, case expects %0d", value[16], expect_fault != 0));
    u_host.read_ok(REG_IRQ_STATUS, value);
    if (accepted > 0 && !value[0]) tb_error("IRQ_STATUS has no kernel-done bit");
    if (accepted > 0 && !irq) tb_error("irq low with kernel-done enabled and set");
    u_host.read_ok(REG_FAULT_CAUSE, value);
    u_host.read_ok(REG_FAULT_PC, fault_pc);
    u_host.read_ok(REG_FAULT_WHERE, fault_where);
    if (value != 0 || expect_fault != 0)
      void'(tb_check_fault(int'(value), int'(fault_pc), int'(fault_where)));

    // Counters, checked against the testbench's own counts
    for (int n = 0; n < COUNTERS; n++) u_host.read_counter(n, counter[n]);
    $display(
        "counters: mrf reads %0d writes %0d, rfc hits %0d misses %0d, elided %0d, conflicts %0d",
        counter[CNT_MRF_READS], counter[CNT_MRF_WRITES], counter[CNT_RFC_HITS],
        counter[CNT_RFC_MISSES], counter[CNT_ELIDED], counter[CNT_BANK_CONFL]);
    $display("counters: issue used %0d idle %0d, demotions %0d, l1 hits %0d misses %0d, cycles %0d",
             counter[CNT_ISSUE_USED], counter[CNT_ISSUE_IDLE], counter[CNT_DEMOTIONS],
             counter[CNT_L1_HITS], counter[CNT_L1_MISSES], counter[CNT_CYCLES]);
    for (int n = 0; n < COUNTERS; n++) sm_count[n] = longint'(counter[n]);
    u_dut.u_tb_counts.compare(sm_count, rfc_bypass);
    void'(tb_counter_model_check(sm_count[CNT_ISSUE_USED], sm_count[CNT_FMA_ISSUE],
                                 sm_count[CNT_RFC_HITS] + sm_count[CNT_RFC_MISSES]));
    u_dut.u_tb_probe.report();
    u_dut.u_mrf.u_tb_mrf_probe.report(sm_count[CNT_MRF_READS], sm_count[CNT_MRF_WRITES],
                                      sm_count[CNT_BANK_CONFL]);
    u_dut.u_mrf.u_tb_coll_probe.report();
    u_dut.u_lsu.u_return.u_tb_held_probe.report();
    u_dut.u_tb_wb_probe.report();
    u_dut.u_tb_order_check.report();
    $display("measure: %s %s limit %0d bypass %0d mrf_reads %0d mrf_writes %0d cycles %0d issue_used %0d issue_idle %0d fma %0d",
             case_name, build_name, active_limit, rfc_bypass, counter[CNT_MRF_READS],
             counter[CNT_MRF_WRITES], counter[CNT_CYCLES], counter[CNT_ISSUE_USED],
             counter[CNT_ISSUE_IDLE], counter[CNT_FMA_ISSUE]);
    $display("l2: most reads outstanding %0d", u_l2.max_outstanding);
    if ($value$plusargs("load_hits_min=%d", load_hits_min)) check_load_writes(load_hits_min);

    void'(tb_final_check());
    if (tb_errors() != 0) begin
      $display("FAIL top %s (%s): %0d errors", case_name, build_name, tb_errors());
      $fatal(1, "errors");
    end
    $display("PASS top %s (%s) in %0d cycles", case_name, build_name, cycle);
    $finish;
  end

endmodule
