// Handshake and completion assertions for aby_lsu, bound into it
module aby_lsu_checker
  import aby_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    start_access,
    input logic                    smem_idle,
    input logic                    coalesce_idle,
    input logic                    check_fault,
    input logic                    resp_busy,
    input logic                    done_full,
    input logic                    done_push,
    input logic  [ DMEM_TAG_W-1:0] dmem_req_tag,
    input logic                    dmem_req_valid,
    input logic                    dmem_req_ready,
    input logic  [LINE_ADDR_W-1:0] dmem_req_line,
    input mask_t                   dmem_req_mask,
    input logic                    wb_valid,
    input logic                    wb_ready,
    input warp_t                   wb_warp,
    input seq_t                    wb_seq,
    input logic                    wb_last,
    input logic                    mrfwr_valid,
    input logic                    mrfwr_ready,
    input reg_t                    mrfwr_rd,
    input logic                    dmem_resp_valid,
    input logic                    dmem_resp_ready
);

  // Request payload held while the L1 is not ready
  assert property (@(posedge clk) disable iff (!rst_n)
    dmem_req_valid && !dmem_req_ready |=> dmem_req_valid && $stable(
      dmem_req_line
  ) && $stable(
      dmem_req_mask
  ) && $stable(
      dmem_req_tag
  ))
  else $error("dmem request changed before ready");

  // Write-back and MRF write payloads held while not ready
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid && !wb_ready |=> wb_valid && $stable(
      wb_warp
  ) && $stable(
      wb_seq
  ) && $stable(
      wb_last
  ))
  else $error("write-back changed before ready");

  assert property (@(posedge clk) disable iff (!rst_n)
    mrfwr_valid && !mrfwr_ready |=> mrfwr_valid && $stable(
      mrfwr_rd
  ))
  else $error("MRF write changed before ready");

  // Accesses start only on idle engines and never for a faulting instruction
  assert property (@(posedge clk) disable iff (!rst_n)
    start_access |-> smem_idle && coalesce_idle && !check_fault)
  else $error("access started on a busy engine or a faulting instruction");

  // The completion queue never overflows, and responses land only in an empty stage
  assert property (@(posedge clk) disable iff (!rst_n) done_push |-> !done_full)
  else $error("completion queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) dmem_resp_valid && dmem_resp_ready |-> !resp_busy)
  else $error("response accepted into a busy stage");

  // Nothing is accepted while reset is asserted
  assert property (@(posedge clk) !rst_n |-> !dmem_resp_ready)
  else $error("response accepted in reset");

endmodule

bind aby_lsu aby_lsu_checker u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .start_access   (start_access),
    .smem_idle      (smem_idle),
    .coalesce_idle  (coalesce_idle),
    .check_fault    (check_fault),
    .resp_busy      (resp_busy),
    .done_full      (done_full),
    .done_push      (done_push),
    .dmem_req_tag   (dmem.req_tag),
    .dmem_req_valid (dmem.req_valid),
    .dmem_req_ready (dmem.req_ready),
    .dmem_req_line  (dmem.req_line),
    .dmem_req_mask  (dmem.req_mask),
    .wb_valid       (wb.valid),
    .wb_ready       (wb.ready),
    .wb_warp        (wb.warp),
    .wb_seq         (wb.seq),
    .wb_last        (wb.last),
    .mrfwr_valid    (mrfwr.valid),
    .mrfwr_ready    (mrfwr.ready),
    .mrfwr_rd       (mrfwr.rd),
    .dmem_resp_valid(dmem.resp_valid),
    .dmem_resp_ready(dmem.resp_ready)
);
