// Reset from unknown state on the synthesized aby_sm, for Icarus
`timescale 1ns / 1ps
module tb_aby_gate_reset;

  localparam integer RESET_CYCLES = 16;
  localparam integer CHECK_CYCLES = 32;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  // Inputs held idle
  reg         m_axi_awready = 1'b0;
  reg         m_axi_wready = 1'b0;
  reg         m_axi_bvalid = 1'b0;
  reg [5:0]   m_axi_bid = 6'd0;
  reg [1:0]   m_axi_bresp = 2'd0;
  reg         m_axi_arready = 1'b0;
  reg         m_axi_rvalid = 1'b0;
  reg [5:0]   m_axi_rid = 6'd0;
  reg [255:0] m_axi_rdata = 256'd0;
  reg [1:0]   m_axi_rresp = 2'd0;
  reg         m_axi_rlast = 1'b0;
  reg         s_axil_awvalid = 1'b0;
  reg [11:0]  s_axil_awaddr = 12'd0;
  reg [2:0]   s_axil_awprot = 3'd0;
  reg         s_axil_wvalid = 1'b0;
  reg [31:0]  s_axil_wdata = 32'd0;
  reg [3:0]   s_axil_wstrb = 4'd0;
  reg         s_axil_bready = 1'b0;
  reg         s_axil_arvalid = 1'b0;
  reg [11:0]  s_axil_araddr = 12'd0;
  reg [2:0]   s_axil_arprot = 3'd0;
  reg         s_axil_rready = 1'b0;

  // Control outputs
  wire m_axi_awvalid;
  wire m_axi_wvalid;
  wire m_axi_bready;
  wire m_axi_arvalid;
  wire m_axi_rready;
  wire s_axil_awready;
  wire s_axil_wready;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire s_axil_rvalid;
  wire irq;

  aby_sm u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (),
    .m_axi_awaddr  (),
    .m_axi_awlen   (),
    .m_axi_awsize  (),
    .m_axi_awburst (),
    .m_axi_awlock  (),
    .m_axi_awcache (),
    .m_axi_awprot  (),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (),
    .m_axi_wstrb   (),
    .m_axi_wlast   (),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (),
    .m_axi_araddr  (),
    .m_axi_arlen   (),
    .m_axi_arsize  (),
    .m_axi_arburst (),
    .m_axi_arlock  (),
    .m_axi_arcache (),
    .m_axi_arprot  (),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awprot (s_axil_awprot),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arprot (s_axil_arprot),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rdata  (),
    .s_axil_rresp  (),
    .irq           (irq)
  );

  wire [10:0] control = {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready,
                         s_axil_awready, s_axil_wready, s_axil_bvalid, s_axil_arready,
                         s_axil_rvalid, irq};

  always #1 clk = ~clk;

  integer cycle;
  integer errors;

  // Sampled shortly after each rising edge, from the last reset cycle on
  initial begin
    errors = 0;
    for (cycle = 0; cycle < RESET_CYCLES + CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      if (cycle == RESET_CYCLES - 1) rst_n <= 1'b1;
      #0.5;
      if (cycle >= RESET_CYCLES - 1 && ^control === 1'bx) begin
        errors = errors + 1;
        $display("cycle %0d (reset %b): control outputs %b", cycle, rst_n, control);
      end
    end
    if (errors == 0) begin
      $display("PASS gate reset: control outputs known from reset cycle %0d for %0d cycles",
               RESET_CYCLES, CHECK_CYCLES + 1);
    end else begin
      $display("FAIL gate reset: %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
