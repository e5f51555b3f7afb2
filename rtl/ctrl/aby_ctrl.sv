// Placeholder for aby_ctrl: ports only, outputs tied off until the unit is built
module aby_ctrl
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input logic s_axil_awvalid,
  output logic s_axil_awready,
  input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input logic [2:0] s_axil_awprot,
  input logic s_axil_wvalid,
  output logic s_axil_wready,
  input logic [AXIL_DATA_W-1:0] s_axil_wdata,
  input logic [3:0] s_axil_wstrb,
  output logic s_axil_bvalid,
  input logic s_axil_bready,
  output logic [1:0] s_axil_bresp,
  input logic s_axil_arvalid,
  output logic s_axil_arready,
  input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  input logic [2:0] s_axil_arprot,
  output logic s_axil_rvalid,
  input logic s_axil_rready,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [1:0] s_axil_rresp,
  output logic irq,
  aby_ctx_if.ctrl ctx,
  aby_launch_if.ctrl launch,
  aby_mrfwr_if.src hidden_wr,
  aby_fault_if.ctrl fault_sched,
  aby_fault_if.ctrl fault_simt,
  aby_fault_if.ctrl fault_lsu,
  aby_fault_if.ctrl fault_l1d,
  aby_count_if.ctrl count,
  aby_debug_if.ctrl dbg
);

  assign s_axil_awready = '0;
  assign s_axil_wready = '0;
  assign s_axil_bvalid = '0;
  assign s_axil_bresp = '0;
  assign s_axil_arready = '0;
  assign s_axil_rvalid = '0;
  assign s_axil_rdata = '0;
  assign s_axil_rresp = '0;
  assign irq = 1'b0;
  assign ctx.kparam = '0;
  assign ctx.kernel_start = '0;
  assign ctx.kernel_active = '0;
  assign ctx.warp_valid = '0;
  assign ctx.warp_cta = '0;
  assign ctx.warp_index = '0;
  assign ctx.cta_id = '0;
  assign ctx.cta_smem_base = '0;
  assign ctx.kill_valid = '0;
  assign ctx.kill_cta = '0;
  assign ctx.warp_killed = '0;
  assign ctx.rfc_bypass = '0;
  assign ctx.active_limit = '0;
  assign ctx.halt_req = '0;
  assign launch.valid = '0;
  assign launch.warp = '0;
  assign launch.cta = '0;
  assign launch.pc = '0;
  assign launch.mask = '0;
  assign hidden_wr.valid = '0;
  assign hidden_wr.warp = '0;
  assign hidden_wr.rd = '0;
  assign hidden_wr.beat = '0;
  assign hidden_wr.mask = '0;
  assign hidden_wr.data = '0;
  assign hidden_wr.seq = '0;
  assign dbg.sel_warp = '0;
  assign dbg.sel_reg = '0;
  assign dbg.sel_lane = '0;
  assign dbg.rd_req = '0;

endmodule
