// Handshake and slot accounting checks for aby_ctrl
module aby_ctrl_checker
  import aby_pkg::*;
(
  input logic                         clk,
  input logic                         rst_n,
  input logic                         s_axil_awvalid,
  input logic                         s_axil_awready,
  input logic       [AXIL_ADDR_W-1:0] s_axil_awaddr,
  input logic                         s_axil_wvalid,
  input logic                         s_axil_wready,
  input logic       [AXIL_DATA_W-1:0] s_axil_wdata,
  input logic       [            3:0] s_axil_wstrb,
  input logic                         s_axil_bvalid,
  input logic                         s_axil_bready,
  input logic       [            1:0] s_axil_bresp,
  input logic                         s_axil_arvalid,
  input logic                         s_axil_arready,
  input logic       [AXIL_ADDR_W-1:0] s_axil_araddr,
  input logic                         s_axil_rvalid,
  input logic                         s_axil_rready,
  input logic       [AXIL_DATA_W-1:0] s_axil_rdata,
  input logic       [            1:0] s_axil_rresp,
  input logic                         hidden_valid,
  input logic                         hidden_ready,
  input warp_t                        hidden_warp,
  input beat_t                        hidden_beat,
  input lane_data_t                   hidden_data,
  input logic                         launch_valid,
  input warp_t                        launch_warp,
  input cta_t                         launch_cta,
  input logic                         done_valid,
  input warp_t                        done_warp,
  input logic                         kernel_start,
  input logic                         kill_valid,
  input cta_t                         kill_cta,
  input logic       [            2:0] queue_count,
  input logic       [      WARPS-1:0] warp_busy,
  input logic       [      WARPS-1:0] warp_usable,
  input logic       [      WARPS-1:0] warp_valid,
  input logic       [      WARPS-1:0] warp_killed,
  input cta_t       [      WARPS-1:0] warp_cta,
  input logic       [       CTAS-1:0] cta_busy,
  input logic       [       CTAS-1:0] cta_usable,
  input logic       [       CTAS-1:0] cta_killed,
  input logic       [       WARP_W:0] free_warps
);

  localparam int unsigned QUEUE_DEPTH = 4;

  // Nothing moves while reset is asserted
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !(s_axil_awready || s_axil_wready || s_axil_arready || s_axil_bvalid ||
                 s_axil_rvalid));

  // Host side of the AXI4-Lite handshakes
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
    s_axil_awaddr
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
    s_axil_wdata
  ) && $stable(
    s_axil_wstrb
  ));
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
    s_axil_araddr
  ));

  // Slave side of the AXI4-Lite handshakes
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
    s_axil_bresp
  ));
  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
    s_axil_rdata
  ) && $stable(
    s_axil_rresp
  ));
  a_aw_with_w :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready);

  // Hidden register writes
  a_hidden_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    hidden_valid && !hidden_ready |=>
      hidden_valid && $stable(
    hidden_warp
  ) && $stable(
    hidden_beat
  ) && $stable(
    hidden_data
  ));
  a_hidden_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    hidden_valid |-> warp_busy[hidden_warp] && !warp_valid[hidden_warp]);

  // Queue and slot accounting
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= 3'(QUEUE_DEPTH));
  a_valid_in_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (warp_valid & ~warp_busy) == '0);
  a_busy_in_usable :
  assert property (@(posedge clk) disable iff (!rst_n) (warp_busy & ~warp_usable) == '0);
  a_killed_in_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (warp_killed & ~warp_valid) == '0);
  a_free_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_warps) <= $countones(
    warp_usable & ~warp_busy
  ));
  a_cta_in_usable :
  assert property (@(posedge clk) disable iff (!rst_n) (cta_busy & ~cta_usable) == '0);
  a_killed_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (cta_killed & ~cta_busy) == '0);

  for (genvar s = 0; s < WARPS; s++) begin : g_warp
    a_warp_in_cta :
    assert property (@(posedge clk) disable iff (!rst_n) warp_busy[s] |-> cta_busy[warp_cta[s]]);
  end

  // Launch, end and kill
  a_launch_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    launch_valid |-> warp_valid[launch_warp] && cta_busy[launch_cta] &&
                     (warp_cta[launch_warp] == launch_cta));
  a_done_valid_warp :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid |-> warp_valid[done_warp]);
  a_kernel_start_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
    kernel_start |-> (cta_busy == '0) && (warp_busy == '0));
  a_kill_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    kill_valid |-> cta_busy[kill_cta] && cta_killed[kill_cta]);

endmodule

bind aby_ctrl aby_ctrl_checker u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .s_axil_awvalid(s_axil_awvalid),
  .s_axil_awready(s_axil_awready),
  .s_axil_awaddr (s_axil_awaddr),
  .s_axil_wvalid (s_axil_wvalid),
  .s_axil_wready (s_axil_wready),
  .s_axil_wdata  (s_axil_wdata),
  .s_axil_wstrb  (s_axil_wstrb),
  .s_axil_bvalid (s_axil_bvalid),
  .s_axil_bready (s_axil_bready),
  .s_axil_bresp  (s_axil_bresp),
  .s_axil_arvalid(s_axil_arvalid),
  .s_axil_arready(s_axil_arready),
  .s_axil_araddr (s_axil_araddr),
  .s_axil_rvalid (s_axil_rvalid),
  .s_axil_rready (s_axil_rready),
  .s_axil_rdata  (s_axil_rdata),
  .s_axil_rresp  (s_axil_rresp),
  .hidden_valid  (hidden_valid),
  .hidden_ready  (hidden_ready),
  .hidden_warp   (hidden_warp),
  .hidden_beat   (hidden_beat),
  .hidden_data   (hidden_data),
  .launch_valid  (launch_valid),
  .launch_warp   (launch_warp),
  .launch_cta    (launch_cta),
  .done_valid    (done_valid),
  .done_warp     (done_warp),
  .kernel_start  (kernel_start),
  .kill_valid    (kill_valid),
  .kill_cta      (kill_cta),
  .queue_count   (queue_count),
  .warp_busy     (warp_busy),
  .warp_usable   (warp_usable),
  .warp_valid    (warp_valid),
  .warp_killed   (warp_killed),
  .warp_cta      (warp_cta),
  .cta_busy      (cta_busy),
  .cta_usable    (cta_usable),
  .cta_killed    (cta_killed),
  .free_warps    (free_warps)
);
