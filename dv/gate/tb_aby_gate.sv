// Gate-level testbench: the synthesized aby_sm runs one saxpy launch against the
// L2 model, and the output array is checked against a plain C fused multiply-add.
module tb_aby_gate;
  import aby_pkg::*;
  import aby_tb_pkg::*;

  import "DPI-C" function int aby_gate_fmaf(
    input int a,
    input int b,
    input int c
  );

  logic                     clk;
  logic                     rst_n;
  longint                   cycle;
  longint                   max_cycles;

  // AXI4 master side
  logic                     awvalid;
  logic                     awready;
  logic   [   AXI_ID_W-1:0] awid;
  logic   [ AXI_ADDR_W-1:0] awaddr;
  logic   [            7:0] awlen;
  logic   [            2:0] awsize;
  logic   [            1:0] awburst;
  logic                     awlock;
  logic   [            3:0] awcache;
  logic   [            2:0] awprot;
  logic                     wvalid;
  logic                     wready;
  logic   [ AXI_DATA_W-1:0] wdata;
  logic   [ AXI_STRB_W-1:0] wstrb;
  logic                     wlast;
  logic                     bvalid;
  logic                     bready;
  logic   [   AXI_ID_W-1:0] bid;
  logic   [            1:0] bresp;
  logic                     arvalid;
  logic                     arready;
  logic   [   AXI_ID_W-1:0] arid;
  logic   [ AXI_ADDR_W-1:0] araddr;
  logic   [            7:0] arlen;
  logic   [            2:0] arsize;
  logic   [            1:0] arburst;
  logic                     arlock;
  logic   [            3:0] arcache;
  logic   [            2:0] arprot;
  logic                     rvalid;
  logic                     rready;
  logic   [   AXI_ID_W-1:0] rid;
  logic   [ AXI_DATA_W-1:0] rdata;
  logic   [            1:0] rresp;
  logic                     rlast;

  // AXI4-Lite host side
  logic                     s_awvalid;
  logic                     s_awready;
  logic   [AXIL_ADDR_W-1:0] s_awaddr;
  logic   [            2:0] s_awprot;
  logic                     s_wvalid;
  logic                     s_wready;
  logic   [AXIL_DATA_W-1:0] s_wdata;
  logic   [            3:0] s_wstrb;
  logic                     s_bvalid;
  logic                     s_bready;
  logic   [            1:0] s_bresp;
  logic                     s_arvalid;
  logic                     s_arready;
  logic   [AXIL_ADDR_W-1:0] s_araddr;
  logic   [            2:0] s_arprot;
  logic                     s_rvalid;
  logic                     s_rready;
  logic   [AXIL_DATA_W-1:0] s_rdata;
  logic   [            1:0] s_rresp;
  logic                     irq;

  aby_sm u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awvalid (awvalid),
    .m_axi_awready (awready),
    .m_axi_awid    (awid),
    .m_axi_awaddr  (awaddr),
    .m_axi_awlen   (awlen),
    .m_axi_awsize  (awsize),
    .m_axi_awburst (awburst),
    .m_axi_awlock  (awlock),
    .m_axi_awcache (awcache),
    .m_axi_awprot  (awprot),
    .m_axi_wvalid  (wvalid),
    .m_axi_wready  (wready),
    .m_axi_wdata   (wdata),
    .m_axi_wstrb   (wstrb),
    .m_axi_wlast   (wlast),
    .m_axi_bvalid  (bvalid),
    .m_axi_bready  (bready),
    .m_axi_bid     (bid),
    .m_axi_bresp   (bresp),
    .m_axi_arvalid (arvalid),
    .m_axi_arready (arready),
    .m_axi_arid    (arid),
    .m_axi_araddr  (araddr),
    .m_axi_arlen   (arlen),
    .m_axi_arsize  (arsize),
    .m_axi_arburst (arburst),
    .m_axi_arlock  (arlock),
    .m_axi_arcache (arcache),
    .m_axi_arprot  (arprot),
    .m_axi_rvalid  (rvalid),
    .m_axi_rready  (rready),
    .m_axi_rid     (rid),
    .m_axi_rdata   (rdata),
    .m_axi_rresp   (rresp),
    .m_axi_rlast   (rlast),
    .s_axil_awvalid(s_awvalid),
    .s_axil_awready(s_awready),
    .s_axil_awaddr (s_awaddr),
    .s_axil_awprot (s_awprot),
    .s_axil_wvalid (s_wvalid),
    .s_axil_wready (s_wready),
    .s_axil_wdata  (s_wdata),
    .s_axil_wstrb  (s_wstrb),
    .s_axil_bvalid (s_bvalid),
    .s_axil_bready (s_bready),
    .s_axil_bresp  (s_bresp),
    .s_axil_arvalid(s_arvalid),
    .s_axil_arready(s_arready),
    .s_axil_araddr (s_araddr),
    .s_axil_arprot (s_arprot),
    .s_axil_rvalid (s_rvalid),
    .s_axil_rready (s_rready),
    .s_axil_rdata  (s_rdata),
    .s_axil_rresp  (s_rresp),
    .irq           (irq)
  );

  aby_tb_l2 u_l2 (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(awvalid),
    .awready(awready),
    .awid   (awid),
    .awaddr (awaddr),
    .awlen  (awlen),
    .awsize (awsize),
    .awburst(awburst),
    .awlock (awlock),
    .wvalid (wvalid),
    .wready (wready),
    .wdata  (wdata),
    .wstrb  (wstrb),
    .wlast  (wlast),
    .bvalid (bvalid),
    .bready (bready),
    .bid    (bid),
    .bresp  (bresp),
    .arvalid(arvalid),
    .arready(arready),
    .arid   (arid),
    .araddr (araddr),
    .arlen  (arlen),
    .arsize (arsize),
    .arburst(arburst),
    .arlock (arlock),
    .rvalid (rvalid),
    .rready (rready),
    .rid    (rid),
    .rdata  (rdata),
    .rresp  (rresp),
    .rlast  (rlast)
  );

  aby_tb_host u_host (
    .clk    (clk),
    .rst_n  (rst_n),
    .awvalid(s_awvalid),
    .awready(s_awready),
    .awaddr (s_awaddr),
    .awprot (s_awprot),
    .wvalid (s_wvalid),
    .wready (s_wready),
    .wdata  (s_wdata),
    .wstrb  (s_wstrb),
    .bvalid (s_bvalid),
    .bready (s_bready),
    .bresp  (s_bresp),
    .arvalid(s_arvalid),
    .arready(s_arready),
    .araddr (s_araddr),
    .arprot (s_arprot),
    .rvalid (s_rvalid),
    .rready (s_rready),
    .rdata  (s_rdata),
    .rresp  (s_rresp)
  );

  initial clk = 0;
  always #1 clk = ~clk;

  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    if (max_cycles > 0 && cycle > max_cycles) begin
      $display("FAIL: watchdog expired after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic wait_idle();
    logic [31:0] status;
    forever begin
      u_host.read_ok(REG_STATUS, status);
      if (!status[1] && status[4:2] == 0) break;
      repeat (50) @(posedge clk);
    end
  endtask

  initial begin
    string cfg;
    string elf;
    int pc, arg, gx, gy, gz, cx, cy, cz, regs, smem, base, limit, expect_result;
    int active_limit, rfc_bypass, expect_fault, expect_fault_lane;
    int count, x_addr, y_addr, out_addr, scale, differences, got, want;
    logic [31:0] value;
    logic [1:0] resp;

    rst_n = 0;
    max_cycles = 0;
    if (!$value$plusargs("case=%s", cfg) || !$value$plusargs("elf=%s", elf))
      $fatal(1, "usage: +case=<cfg> +elf=<program>");
    if (tb_case_load(cfg, elf) != 1) $fatal(1, "case %s does not load one launch", cfg);
    tb_case_config(active_limit, rfc_bypass, max_cycles, expect_fault, expect_fault_lane);
    if (max_cycles == 0) max_cycles = 200000;

    repeat (10) @(posedge clk);
    rst_n <= 1;

    u_host.read_ok(REG_ID, value);
    if (value != 32'h4142_5931) $fatal(1, "ID reads 0x%08x", value);

    // One launch, written register by register as the host driver does
    tb_case_launch(0, pc, arg, gx, gy, gz, cx, cy, cz, regs, smem, base, limit, expect_result);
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
    u_host.write(REG_K_LAUNCH, 1, resp);
    u_host.read_ok(REG_K_LAUNCH_STATUS, value);
    if (value[3:0] != LAUNCH_OK) $fatal(1, "launch refused with status %0d", value[3:0]);
    wait_idle();

    u_host.read_ok(REG_K_DONE, value);
    if (value[15:0] != 16'd1 || value[16]) $fatal(1, "K_DONE reads 0x%08x", value);
    u_host.read_ok(REG_FAULT_CAUSE, value);
    if (value != 0) $fatal(1, "fault cause %0d", value);

    // Arguments: count, x, y, out, then the scale factor as float bits
    count    = tb_l2_read32(arg);
    x_addr   = tb_l2_read32(arg + 4);
    y_addr   = tb_l2_read32(arg + 8);
    out_addr = tb_l2_read32(arg + 12);
    scale    = tb_l2_read32(arg + 16);
    differences = 0;
    for (int i = 0; i < count; i++) begin
      want = aby_gate_fmaf(scale, tb_l2_read32(x_addr + 4 * i), tb_l2_read32(y_addr + 4 * i));
      got  = tb_l2_read32(out_addr + 4 * i);
      if (got != want) begin
        differences++;
        if (differences <= 10) $display("out[%0d] = 0x%08x, expected 0x%08x", i, got, want);
      end
    end

    // The words past the count must still hold the zero fill
    for (int i = count; i < count + 32; i++) begin
      if (tb_l2_read32(out_addr + 4 * i) != 0) begin
        differences++;
        $display("out[%0d] written past the count", i);
      end
    end

    if (differences != 0 || tb_errors() != 0) begin
      $display("FAIL gate saxpy: %0d words differ, %0d testbench errors", differences, tb_errors());
      $fatal(1, "mismatch");
    end
    $display("PASS gate saxpy: %0d results in %0d cycles", count, cycle);
    $finish;
  end

endmodule
