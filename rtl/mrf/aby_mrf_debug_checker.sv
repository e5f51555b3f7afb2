// Invariants of MRF debug reads, bound into aby_mrf_debug
module aby_mrf_debug_checker
  import aby_pkg::*;
  import aby_mrf_pkg::*;
(
  input logic                           clk,
  input logic                           rst_n,
  input logic                           rd_req,
  input logic                           rd_valid,
  input logic                           dbg_pend,
  input warp_t                          dbg_warp,
  input reg_t                           dbg_reg,
  input logic [MRF_BANKS-1:0]           dbg_grant,
  input logic [MRF_WQ_DEPTH-1:0]        wq_entry_valid,
  input warp_t [MRF_WQ_DEPTH-1:0]       wq_entry_warp,
  input reg_t [MRF_WQ_DEPTH-1:0]        wq_entry_rd
);

  // A debug read never passes a queued write of its register
  for (genvar e = 0; e < MRF_WQ_DEPTH; e++) begin : g_search
    assert property (@(posedge clk) disable iff (!rst_n)
      (|dbg_grant) && wq_entry_valid[e] |->
      wq_entry_warp[e] != dbg_warp || wq_entry_rd[e] != dbg_reg)
    else $error("aby_mrf: debug read passed a queued write");
  end

  // One answer per request
  logic open_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_q <= 1'b0;
    end else if (rd_valid) begin
      open_q <= 1'b0;
    end else if (rd_req && !dbg_pend) begin
      open_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) rd_valid |-> open_q)
  else $error("aby_mrf: debug answer without a request");

  assert property (@(posedge clk) disable iff (!rst_n) $countones(dbg_grant) <= 1)
  else $error("aby_mrf: debug read granted on two banks");

endmodule

bind aby_mrf_debug aby_mrf_debug_checker u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .rd_req        (dbg.rd_req),
  .rd_valid      (dbg.rd_valid),
  .dbg_pend      (dbg_pend),
  .dbg_warp      (dbg_warp),
  .dbg_reg       (dbg_reg),
  .dbg_grant     (dbg_grant),
  .wq_entry_valid(wq_entry_valid),
  .wq_entry_warp (wq_entry_warp),
  .wq_entry_rd   (wq_entry_rd)
);
