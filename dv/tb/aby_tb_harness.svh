// SM, L2 model, host driver and clock of the top-level and gate-level testbenches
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
