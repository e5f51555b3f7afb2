// AXI, response and MSHR assertions for aby_l1d, bound into it
module aby_l1d_checker
  import aby_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [  AXI_ID_W-1:0] m_axi_awid,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic                  m_axi_awlock,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bready,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic [  AXI_ID_W-1:0] m_axi_arid,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic                  m_axi_arlock,
    input logic [           7:0] m_axi_arlen,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,
    input logic [  AXI_ID_W-1:0] m_axi_rid,
    input logic                  m_axi_rlast,
    input logic [  L1_MSHRS-1:0] mshr_valid,
    input logic                  running
);

  // Payload held while valid waits for ready
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlock
  ) && $stable(
      m_axi_arlen
  ))
  else $error("AR payload changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlock
  ) && $stable(
      m_axi_awlen
  ))
  else $error("AW payload changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("W payload changed before ready");

  // Nothing starts or is accepted in reset
  assert property (@(posedge clk) !rst_n |=> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid)
  else $error("AXI request during reset");

  assert property (@(posedge clk) !rst_n |-> !m_axi_rready && !m_axi_bready)
  else $error("AXI response accepted during reset");

  // Reads outstanding never exceed the MSHRs
  int unsigned reads_outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding <= 0;
    end else begin
      reads_outstanding <= reads_outstanding + 32'(m_axi_arvalid && m_axi_arready)
          - 32'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding <= L1_MSHRS)
  else $error("%0d reads outstanding, more than the MSHRs", reads_outstanding);

  // Every read and its beats belong to a busy MSHR
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> mshr_valid[m_axi_arid[$clog2(
      L1_MSHRS
  )-1:0]] && (int'(m_axi_arid) < L1_MSHRS))
  else $error("AR for an idle MSHR");

  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && m_axi_rready |-> mshr_valid[m_axi_rid[$clog2(
      L1_MSHRS
  )-1:0]])
  else $error("R beat for an idle MSHR");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> int'(m_axi_rid) < L1_MSHRS)
  else $error("R beat on an ID above the MSHRs");

  // An exclusive write repeats its read's ID and address
  logic [63:0] exclusive_read_seen;
  logic [63:0][AXI_ADDR_W-1:0] exclusive_read_addr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exclusive_read_seen <= '0;
    end else begin
      if (m_axi_arvalid && m_axi_arready && m_axi_arlock) begin
        exclusive_read_seen[m_axi_arid] <= 1'b1;
        exclusive_read_addr[m_axi_arid] <= m_axi_araddr;
      end
      if (m_axi_awvalid && m_axi_awready && m_axi_awlock) begin
        exclusive_read_seen[m_axi_awid] <= 1'b0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && m_axi_awlock |-> exclusive_read_seen[m_axi_awid]
      && exclusive_read_addr[m_axi_awid] == m_axi_awaddr && m_axi_awlen == 8'd3)
  else $error("exclusive write without a matching exclusive read");

  assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awlock |-> m_axi_awid == AXI_STORE_ID)
  else $error("store on another AWID");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rready |-> running)
  else $error("R accepted before reset ended");

endmodule

bind aby_l1d aby_l1d_checker u_checker (.*);
