// Aboyne-SM streaming multiprocessor top level. The units are joined by
// interfaces inside, and the outside is one AXI4 master toward the L2, one
// AXI4-Lite slave for the host and one level interrupt.
module aby_sm
  import aby_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  // AXI4 master toward the L2
  output logic                  m_axi_awvalid,
  input  logic                  m_axi_awready,
  output logic [AXI_ID_W-1:0]   m_axi_awid,
  output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  output logic [7:0]            m_axi_awlen,
  output logic [2:0]            m_axi_awsize,
  output logic [1:0]            m_axi_awburst,
  output logic                  m_axi_awlock,
  output logic [3:0]            m_axi_awcache,
  output logic [2:0]            m_axi_awprot,
  output logic                  m_axi_wvalid,
  input  logic                  m_axi_wready,
  output logic [AXI_DATA_W-1:0] m_axi_wdata,
  output logic [AXI_STRB_W-1:0] m_axi_wstrb,
  output logic                  m_axi_wlast,
  input  logic                  m_axi_bvalid,
  output logic                  m_axi_bready,
  input  logic [AXI_ID_W-1:0]   m_axi_bid,
  input  logic [1:0]            m_axi_bresp,
  output logic                  m_axi_arvalid,
  input  logic                  m_axi_arready,
  output logic [AXI_ID_W-1:0]   m_axi_arid,
  output logic [AXI_ADDR_W-1:0] m_axi_araddr,
  output logic [7:0]            m_axi_arlen,
  output logic [2:0]            m_axi_arsize,
  output logic [1:0]            m_axi_arburst,
  output logic                  m_axi_arlock,
  output logic [3:0]            m_axi_arcache,
  output logic [2:0]            m_axi_arprot,
  input  logic                  m_axi_rvalid,
  output logic                  m_axi_rready,
  input  logic [AXI_ID_W-1:0]   m_axi_rid,
  input  logic [AXI_DATA_W-1:0] m_axi_rdata,
  input  logic [1:0]            m_axi_rresp,
  input  logic                  m_axi_rlast,

  // AXI4-Lite slave from the host
  input  logic                   s_axil_awvalid,
  output logic                   s_axil_awready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input  logic [2:0]             s_axil_awprot,
  input  logic                   s_axil_wvalid,
  output logic                   s_axil_wready,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
  input  logic [3:0]             s_axil_wstrb,
  output logic                   s_axil_bvalid,
  input  logic                   s_axil_bready,
  output logic [1:0]             s_axil_bresp,
  input  logic                   s_axil_arvalid,
  output logic                   s_axil_arready,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
  input  logic [2:0]             s_axil_arprot,
  output logic                   s_axil_rvalid,
  input  logic                   s_axil_rready,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata,
  output logic [1:0]             s_axil_rresp,

  output logic                   irq
);

  // Unit boundaries
  aby_ctx_if       ctx ();
  aby_launch_if    launch ();
  aby_ibuf_if      ibuf ();
  aby_redirect_if  redirect ();
  aby_simt_if      simt_sched ();
  aby_branch_if    branch ();
  aby_issue_if     issue ();
  aby_operand_if   operand ();
  aby_exec_if      exec_alu ();
  aby_exec_if      exec_fpu ();
  aby_exec_if      exec_div ();
  aby_exec_if      exec_lsu ();
  aby_wb_if        wb_alu ();
  aby_wb_if        wb_fpu ();
  aby_wb_if        wb_div ();
  aby_wb_if        wb_lsu ();
  aby_done_if      done ();
  aby_slot_if      slot ();
  aby_mrfwr_if     mrfwr_rfc0 ();
  aby_mrfwr_if     mrfwr_rfc1 ();
  aby_mrfwr_if     mrfwr_lsu ();
  aby_mrfwr_if     mrfwr_ctrl ();
  aby_wq_if        wq ();
  aby_lsu_sched_if lsu_sched ();
  aby_dmem_if      dmem ();
  aby_ifill_if     ifill ();
  aby_fcsr_if      fcsr ();
  aby_fault_if     fault_sched ();
  aby_fault_if     fault_simt ();
  aby_fault_if     fault_lsu ();
  aby_fault_if     fault_l1d ();
  aby_count_if     count ();
  aby_debug_if     dbg ();

  // Control, launch and host registers
  aby_ctrl u_ctrl (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_axil_awvalid (s_axil_awvalid),
    .s_axil_awready (s_axil_awready),
    .s_axil_awaddr  (s_axil_awaddr),
    .s_axil_awprot  (s_axil_awprot),
    .s_axil_wvalid  (s_axil_wvalid),
    .s_axil_wready  (s_axil_wready),
    .s_axil_wdata   (s_axil_wdata),
    .s_axil_wstrb   (s_axil_wstrb),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr),
    .s_axil_arprot  (s_axil_arprot),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rready  (s_axil_rready),
    .s_axil_rdata   (s_axil_rdata),
    .s_axil_rresp   (s_axil_rresp),
    .irq            (irq),
    .ctx            (ctx.ctrl),
    .launch         (launch.ctrl),
    .hidden_wr      (mrfwr_ctrl.src),
    .fault_sched    (fault_sched.ctrl),
    .fault_simt     (fault_simt.ctrl),
    .fault_lsu      (fault_lsu.ctrl),
    .fault_l1d      (fault_l1d.ctrl),
    .count          (count.ctrl),
    .dbg            (dbg.ctrl)
  );

  // Front end
  aby_fetch u_fetch (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctx      (ctx.fetch),
    .launch   (launch.sink),
    .ibuf     (ibuf.fetch),
    .redirect (redirect.fetch),
    .ifill    (ifill.fetch),
    .dbg      (dbg.fetch)
  );

  aby_sched u_sched (
    .clk    (clk),
    .rst_n  (rst_n),
    .ctx    (ctx.unit),
    .launch (launch.sched),
    .ibuf   (ibuf.sched),
    .simt   (simt_sched.sched),
    .issue  (issue.src),
    .done   (done.sched),
    .slot   (slot.sched),
    .lsu    (lsu_sched.sched),
    .wq     (wq.sched),
    .fault  (fault_sched.src),
    .count  (count.sched),
    .dbg    (dbg.sched)
  );

  aby_simt u_simt (
    .clk      (clk),
    .rst_n    (rst_n),
    .ctx      (ctx.unit),
    .launch   (launch.sink),
    .branch   (branch.simt),
    .sched    (simt_sched.simt),
    .redirect (redirect.simt),
    .fault    (fault_simt.src),
    .dbg      (dbg.simt)
  );

  // Register path
  aby_rfc u_rfc (
    .clk     (clk),
    .rst_n   (rst_n),
    .ctx     (ctx.unit),
    .issue   (issue.dst),
    .operand (operand.src),
    .slot    (slot.rfc),
    .wb_alu  (wb_alu.wb),
    .wb_fpu  (wb_fpu.wb),
    .wb_div  (wb_div.wb),
    .wb_lsu  (wb_lsu.wb),
    .done    (done.wb),
    .mrfwr0  (mrfwr_rfc0.src),
    .mrfwr1  (mrfwr_rfc1.src),
    .count   (count.rfc)
  );

  aby_mrf u_mrf (
    .clk        (clk),
    .rst_n      (rst_n),
    .ctx        (ctx.unit),
    .launch     (launch.sink),
    .operand    (operand.dst),
    .exec_alu   (exec_alu.src),
    .exec_fpu   (exec_fpu.src),
    .exec_div   (exec_div.src),
    .exec_lsu   (exec_lsu.src),
    .wr_rfc0    (mrfwr_rfc0.dst),
    .wr_rfc1    (mrfwr_rfc1.dst),
    .wr_lsu     (mrfwr_lsu.dst),
    .wr_ctrl    (mrfwr_ctrl.dst),
    .wq         (wq.mrf),
    .count      (count.mrf),
    .dbg        (dbg.mrf)
  );

  // Execution lanes
  aby_alu u_alu (
    .clk    (clk),
    .rst_n  (rst_n),
    .ctx    (ctx.unit),
    .exec   (exec_alu.unit),
    .wb     (wb_alu.unit),
    .branch (branch.alu)
  );

  aby_fpu u_fpu (
    .clk    (clk),
    .rst_n  (rst_n),
    .launch (launch.sink),
    .exec   (exec_fpu.unit),
    .wb     (wb_fpu.unit),
    .fcsr   (fcsr.owner)
  );

  aby_div u_div (
    .clk   (clk),
    .rst_n (rst_n),
    .exec  (exec_div.unit),
    .wb    (wb_div.unit),
    .fcsr  (fcsr.user)
  );

  // Memory path
  aby_lsu u_lsu (
    .clk   (clk),
    .rst_n (rst_n),
    .ctx   (ctx.unit),
    .exec  (exec_lsu.unit),
    .wb    (wb_lsu.unit),
    .mrfwr (mrfwr_lsu.src),
    .dmem  (dmem.lsu),
    .sched (lsu_sched.lsu),
    .fault (fault_lsu.src),
    .count (count.lsu)
  );

  aby_l1d u_l1d (
    .clk           (clk),
    .rst_n         (rst_n),
    .ctx           (ctx.l1d),
    .dmem          (dmem.l1d),
    .ifill         (ifill.l1d),
    .count         (count.l1d),
    .fault         (fault_l1d.src),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awlock  (m_axi_awlock),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arlock  (m_axi_arlock),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast)
  );

endmodule
