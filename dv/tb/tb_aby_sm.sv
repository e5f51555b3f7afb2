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
  task automatic apply_reset(input int edges);
    rst_n <= 0;
    @(posedge clk);
    u_host.arvalid <= 1;
    u_host.araddr  <= REG_ID;
    u_host.awvalid <= 1;
    u_host.awaddr  <= REG_IRQ_ENABLE;
    u_host.wvalid  <= 1;
    u_host.wdata   <= '0;
    repeat (edges - 1) @(posedge clk);
    u_host.arvalid <= 0;
    u_host.awvalid <= 0;
    u_host.wvalid <= 0;
    rst_n <= 1;
  endtask

  // Host write handshakes, for the withdrawal and reset logs
  longint launch_cycle;
  longint ctrl_cycle;
  always_ff @(posedge clk) begin
    if (s_awvalid && s_awready && s_awaddr == REG_K_LAUNCH) launch_cycle <= cycle;
    if (s_awvalid && s_awready && s_awaddr == REG_CTRL) ctrl_cycle <= cycle;
  end

  // Resets in mid-traffic
  localparam logic [11:0] RESET_REGS[28] = '{
      REG_ID,
      REG_BUILD,
      REG_CTRL,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_ACTIVE_LIMIT,
      REG_CONFIG,
      REG_K_PC,
      REG_K_ARG,
      REG_K_GRID_X,
      REG_K_GRID_Y,
      REG_K_GRID_Z,
      REG_K_CTA_X,
      REG_K_CTA_Y,
      REG_K_CTA_Z,
      REG_K_REGS,
      REG_K_SMEM,
      REG_K_GLOB_BASE,
      REG_K_GLOB_LIMIT,
      REG_K_LAUNCH,
      REG_K_LAUNCH_STATUS,
      REG_K_DONE,
      REG_FAULT_CAUSE,
      REG_FAULT_PC,
      REG_FAULT_WHERE,
      REG_FAULT_COUNT,
      REG_DBG_SEL
  };
  localparam logic [11:0] DEBUG_REGS[4] = '{REG_DBG_DATA, REG_DBG_PC, REG_DBG_ACTIVE, REG_DBG_LIVE};
  localparam logic [11:0] FIRST_READS[7] = '{
      REG_ID,
      REG_BUILD,
      REG_ACTIVE_LIMIT,
      REG_STATUS,
      REG_K_DONE,
      REG_FAULT_CAUSE,
      REG_IRQ_STATUS
  };
  localparam logic [11:0] FIRST_WRITES[5] = '{
      REG_DBG_SEL,
      REG_K_PC,
      REG_K_ARG,
      REG_K_GLOB_BASE,
      REG_K_GLOB_LIMIT
  };

  function automatic logic [31:0] reset_value(input logic [11:0] addr);
    case (addr)
      REG_ID: return 32'h4142_5931;
      REG_BUILD: return LANES == 32 ? 32'h0210_3020 : 32'h0108_1010;
      REG_ACTIVE_LIMIT: return LANES == 32 ? 32'd8 : 32'd4;
      default: return '0;
    endcase
  endfunction

  // Host read handshakes, for the cycle counter after a reset
  longint read_cycle;
  always_ff @(posedge clk) if (s_arvalid && s_arready) read_cycle <= cycle;

  int resets_with_push;

  // Last cycle with irq high, for the check after a reset
  longint irq_cycle;
  always_ff @(posedge clk) if (rst_n && irq) irq_cycle <= cycle;

  // The host offers a read and a write from the first edge in reset and holds them. Both must
  // be taken at the first edge with rst_n high, and the read must return the reset value.
  task automatic reset_with_access(input int number, input int edges, input logic [11:0] read_addr,
                                   input logic [11:0] write_addr, input logic [31:0] write_data,
                                   output longint first);
    longint read_at;
    longint address_at;
    longint data_at;
    logic [31:0] read_data;
    logic [1:0] read_resp;
    logic [1:0] write_resp;
    bit read_done;
    bit write_done;
    bit push_before;
    int waited;

    push_before = u_dut.u_mrf.u_tb_mrf_probe.rfc_push;
    rst_n <= 0;
    u_host.arvalid <= 1;
    u_host.araddr  <= read_addr;
    u_host.awvalid <= 1;
    u_host.awaddr  <= write_addr;
    u_host.wvalid  <= 1;
    u_host.wdata   <= write_data;
    u_host.wstrb   <= 4'hF;
    @(posedge clk);
    $display("reset %0d at cycle %0d (launch + %0d), rst_n low for %0d %s", number, cycle,
             cycle - launch_cycle, edges, edges == 1 ? string'("edge") : string'("edges"));
    repeat (edges - 1) @(posedge clk);
    rst_n <= 1;
    first = cycle + 1;

    // Handshakes and responses of the two transfers
    read_at = -1;
    address_at = -1;
    data_at = -1;
    read_done = 0;
    write_done = 0;
    waited = 0;
    while (!(read_done && write_done) && waited < 100) begin
      @(posedge clk);
      waited++;
      if (u_host.arvalid && s_arready) begin
        read_at = cycle;
        u_host.arvalid <= 0;
        u_host.rready  <= 1;
      end else if (u_host.rready && s_rvalid) begin
        read_data = s_rdata;
        read_resp = s_rresp;
        u_host.rready <= 0;
        read_done = 1;
      end
      if (u_host.awvalid && s_awready) begin
        address_at = cycle;
        u_host.awvalid <= 0;
      end
      if (u_host.wvalid && s_wready) begin
        data_at = cycle;
        u_host.wvalid <= 0;
      end
      if (address_at >= 0 && data_at >= 0 && !write_done) begin
        if (u_host.bready && s_bvalid) begin
          write_resp = s_bresp;
          u_host.bready <= 0;
          write_done = 1;
        end else begin
          u_host.bready <= 1;
        end
      end
    end

    $display("reset %0d: %0d reads and %0d writes outstanding at the L2, %s RFC write-queue push in the cycle before",
             number, u_l2.dropped_reads, u_l2.dropped_writes, push_before ? "an" : "no");
    $display("reset %0d: rst_n high from cycle %0d, read of 0x%03x taken at cycle %0d, write of 0x%03x taken at cycles %0d and %0d",
             number, first, read_addr, read_at, write_addr, address_at, data_at);
    if (!read_done || !write_done) begin
      tb_error($sformatf("reset %0d: the read or the write of the first cycle was not answered in 100 cycles",
                         number));
    end else begin
      if (read_at != first || address_at != first || data_at != first)
        tb_error($sformatf("reset %0d: transfers presented in the first cycle (%0d) were taken at cycles %0d (AR), %0d (AW) and %0d (W)",
                           number, first, read_at, address_at, data_at));
      if (read_resp != 2'b00 || read_data != reset_value(read_addr))
        tb_error($sformatf("reset %0d: first-cycle read of 0x%03x returned 0x%08x with response %0d, expected 0x%08x",
                           number, read_addr, read_data, read_resp, reset_value(read_addr)));
      if (write_resp != 2'b00)
        tb_error($sformatf("reset %0d: first-cycle write of 0x%03x answered %0d", number, write_addr,
                           write_resp));
    end
    if (u_l2.dropped_reads == 0 || u_l2.dropped_writes == 0)
      tb_error($sformatf("reset %0d was taken without both reads and writes outstanding", number));
    resets_with_push += int'(push_before);
  endtask

  // Every register with a reset value, from the host port. The register written in the first
  // cycle holds the written value instead, which shows that the write took effect.
  task automatic check_reset_state(input int number, input longint first, input logic [11:0] written,
                                   input logic [31:0] written_value);
    logic [31:0] value;
    logic [ 1:0] resp;
    int wrong;
    wrong = 0;
    foreach (RESET_REGS[i]) begin
      logic [31:0] expected;
      expected = RESET_REGS[i] == written ? written_value : reset_value(RESET_REGS[i]);
      u_host.read(RESET_REGS[i], value, resp);
      if (resp != 2'b00 || value != expected) begin
        tb_error($sformatf("reset %0d: register 0x%03x reads 0x%08x with response %0d, expected 0x%08x",
                           number, RESET_REGS[i], value, resp, expected));
        wrong++;
      end
    end

    // not halted, so the debug registers answer SLVERR with zero data
    foreach (DEBUG_REGS[i]) begin
      u_host.read(DEBUG_REGS[i], value, resp);
      if (resp != 2'b10 || value != 0) begin
        tb_error($sformatf("reset %0d: debug register 0x%03x reads 0x%08x with response %0d, expected SLVERR",
                           number, DEBUG_REGS[i], value, resp));
        wrong++;
      end
    end

    // Counters: the captured high word before any low-word read, then low and high. Only the
    // cycle and idle-slot counters move while the SM is idle, and they are compared with the
    // cycles from the first one with rst_n high to the handshake, give or take two.
    for (int n = 0; n < COUNTERS; n++) begin
      logic [31:0] low;
      logic [31:0] high;
      longint since;
      longint expected;
      longint slack;
      u_host.read_ok(REG_CNT_BASE + 12'(8 * n + 4), value);
      u_host.read_ok(REG_CNT_BASE + 12'(8 * n), low);
      since = read_cycle - first + 1;
      u_host.read_ok(REG_CNT_BASE + 12'(8 * n + 4), high);
      expected = 0;
      slack = 0;
      if (n == CNT_CYCLES) begin
        expected = since;
        slack = 2;
      end else if (n == CNT_ISSUE_IDLE) begin
        expected = since * longint'(ISSUE_W);
        slack = 2 * longint'(ISSUE_W);
      end
      if (value != 0 || high != 0 || longint'(low) < expected - slack ||
          longint'(low) > expected + slack) begin
        tb_error($sformatf("reset %0d: counter %0d reads 0x%08x_%08x (captured high word 0x%08x before), expected %0d",
                           number, n, high, low, value, expected));
        wrong++;
      end
    end
    if (irq_cycle >= first)
      tb_error($sformatf("reset %0d: irq high at cycle %0d, the first cycle with rst_n high is %0d",
                         number, irq_cycle, first));
    $display("reset %0d: %0d registers, %0d debug registers and %0d counters checked, %0d wrong",
             number, $size(RESET_REGS), $size(DEBUG_REGS), COUNTERS, wrong);
  endtask

  // A reset point: reads and writes outstanding at the L2, and preferably an RFC write-back on
  // its way to the MRF write queue, looked for in the 1,500 cycles after the aim
  task automatic wait_reset_point(input int number, input longint aim);
    bit found;
    found = 0;
    while (cycle + 1 < aim) @(posedge clk);
    for (int waited = 0; waited < 4000 && !found; waited++) begin
      if (u_l2.outstanding_reads() > 0 && u_l2.outstanding_writes() > 0 &&
          (u_dut.u_mrf.u_tb_mrf_probe.rfc_push || waited >= 1500))
        found = 1;
      else @(posedge clk);
    end
    if (!found)
      tb_error($sformatf("reset %0d: no cycle with reads and writes outstanding in 4,000 cycles from %0d",
                         number, aim));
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
    int reset_edges;
    int resets;
    int reset_after_min;
    int reset_after_max;
    string reset_after;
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
    reset_edges = 0;
    resets = 0;
    reset_after_min = 20;
    reset_after_max = 3000;
    void'($value$plusargs("reset_edges=%d", reset_edges));
    void'($value$plusargs("resets=%d", resets));
    if ($value$plusargs("reset_after=%s", reset_after) &&
        $sscanf(reset_after, "%d:%d", reset_after_min, reset_after_max) != 2)
      $fatal(1, "+reset_after=%s is not LOW:HIGH", reset_after);
    if (reset_after_min < 0 || reset_after_max < reset_after_min)
      $fatal(1, "+reset_after=%0d:%0d is not a range", reset_after_min, reset_after_max);
    if (reset_edges < 0 || resets < 0 || resets > 0 && reset_at > 0)
      $fatal(1, "+resets, +reset_edges and +reset_at do not fit together");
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

    apply_reset(6 + $urandom_range(0, 15));

    // Reset in mid-traffic: launch, wait until reads are outstanding, reset, then start over
    if (reset_at > 0) begin
      check_identity();
      launch_all(launches, accepted);
      repeat (reset_at) @(posedge clk);
      for (int i = 0; i < 20000 && u_l2.outstanding_reads() < L1_MSHRS; i++) @(posedge clk);
      $display("reset at cycle %0d with %0d reads and %0d writes outstanding", cycle + 1,
               u_l2.outstanding_reads(), u_l2.outstanding_writes());
      apply_reset(reset_edges > 0 ? reset_edges : 6 + $urandom_range(0, 15));
      if (tb_case_load(cfg, elf) < 0) $fatal(1, "case %s does not reload", cfg);
    end

    // Several resets, each at a random point after the launch with traffic in flight. Every one
    // is followed by a first-cycle read and write and a check of the reset values.
    resets_with_push = 0;
    for (int number = 0; number < resets; number++) begin
      longint first;
      logic [11:0] read_addr;
      logic [11:0] write_addr;
      logic [31:0] write_data;
      check_identity();
      u_host.write_ok(REG_ACTIVE_LIMIT, active_limit);
      if (rfc_bypass > 0) u_host.write_ok(REG_CONFIG, 1);
      u_host.write_ok(REG_IRQ_ENABLE, 32'hF);
      launch_all(launches, accepted);
      wait_reset_point(number, launch_cycle + longint'($urandom_range(reset_after_min,
                                                                      reset_after_max)));

      // Every eighth reset reads the register it writes, which must return the old value
      write_addr = FIRST_WRITES[number%$size(FIRST_WRITES)];
      read_addr = number % 8 == 7 ? write_addr : FIRST_READS[number%$size(FIRST_READS)];
      write_data = write_addr == REG_DBG_SEL ?
          32'(number % WARPS) | 32'(number % 64) << 8 | 32'(number % 32) << 16 :
          32'h1000_0000 + 32'(number) * 32'h104;
      reset_with_access(number, reset_edges > 0 ? reset_edges : 6 + $urandom_range(0, 15),
                        read_addr, write_addr, write_data, first);
      if (tb_case_load(cfg, elf) < 0) $fatal(1, "case %s does not reload", cfg);
      check_reset_state(number, first, write_addr, write_data);
    end
    if (resets > 0)
      $display("resets: %0d taken, %0d of them with an RFC write-queue push in the cycle before",
               resets, resets_with_push);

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
