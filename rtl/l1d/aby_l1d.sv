// Placeholder for aby_l1d: ports only, outputs tied off until the unit is built
module aby_l1d
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  output logic  m_axi_awvalid,
  input logic  m_axi_awready,
  output logic [AXI_ID_W-1:0] m_axi_awid,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  output logic [7:0] m_axi_awlen,
  output logic [2:0] m_axi_awsize,
  output logic [1:0] m_axi_awburst,
  output logic  m_axi_awlock,
  output logic [3:0] m_axi_awcache,
  output logic [2:0] m_axi_awprot,
  output logic  m_axi_wvalid,
  input logic  m_axi_wready,
  output logic [AXI_DATA_W-1:0] m_axi_wdata,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb,
  output logic  m_axi_wlast,
  input logic  m_axi_bvalid,
  output logic  m_axi_bready,
  input logic [AXI_ID_W-1:0] m_axi_bid,
  input logic [1:0] m_axi_bresp,
  output logic  m_axi_arvalid,
  input logic  m_axi_arready,
  output logic [AXI_ID_W-1:0] m_axi_arid,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr,
  output logic [7:0] m_axi_arlen,
  output logic [2:0] m_axi_arsize,
  output logic [1:0] m_axi_arburst,
  output logic  m_axi_arlock,
  output logic [3:0] m_axi_arcache,
  output logic [2:0] m_axi_arprot,
  input logic  m_axi_rvalid,
  output logic  m_axi_rready,
  input logic [AXI_ID_W-1:0] m_axi_rid,
  input logic [AXI_DATA_W-1:0] m_axi_rdata,
  input logic [1:0] m_axi_rresp,
  input logic  m_axi_rlast,
  aby_ctx_if.l1d ctx,
  aby_dmem_if.l1d dmem,
  aby_ifill_if.l1d ifill,
  aby_count_if.l1d count,
  aby_fault_if.src fault
);

  assign m_axi_awvalid = '0;
  assign m_axi_awid = '0;
  assign m_axi_awaddr = '0;
  assign m_axi_awlen = '0;
  assign m_axi_awsize = '0;
  assign m_axi_awburst = '0;
  assign m_axi_awlock = '0;
  assign m_axi_awcache = '0;
  assign m_axi_awprot = '0;
  assign m_axi_wvalid = '0;
  assign m_axi_wdata = '0;
  assign m_axi_wstrb = '0;
  assign m_axi_wlast = '0;
  assign m_axi_bready = '0;
  assign m_axi_arvalid = '0;
  assign m_axi_arid = '0;
  assign m_axi_araddr = '0;
  assign m_axi_arlen = '0;
  assign m_axi_arsize = '0;
  assign m_axi_arburst = '0;
  assign m_axi_arlock = '0;
  assign m_axi_arcache = '0;
  assign m_axi_arprot = '0;
  assign m_axi_rready = '0;
  assign ctx.l1_writes_pending = '0;
  assign dmem.req_ready = '0;
  assign dmem.resp_valid = '0;
  assign dmem.resp_tag = '0;
  assign dmem.resp_mask = '0;
  assign dmem.resp_data = '0;
  assign dmem.resp_err = '0;
  assign dmem.miss_valid = '0;
  assign dmem.miss_tag = '0;
  assign ifill.req_ready = '0;
  assign ifill.resp_valid = '0;
  assign ifill.resp_beat = '0;
  assign ifill.resp_data = '0;
  assign ifill.resp_last = '0;
  assign ifill.resp_err = '0;
  assign count.l1_hits = '0;
  assign count.l1_misses = '0;
  assign fault.valid = '0;
  assign fault.cause = FAULT_NONE;
  assign fault.pc = '0;
  assign fault.lane = '0;
  assign fault.warp_valid = '0;
  assign fault.warp = '0;

endmodule
