// Invariants of the register file cache, bound into aby_rfc
module aby_rfc_checker
  import aby_pkg::*;
#(
  parameter int unsigned ENTRIES = RFC_ENTRIES,
  parameter int unsigned PORTS   = 4
) (
  input logic                                   clk,
  input logic                                   rst_n,
  input logic      [RFC_SLOTS-1:0][ENTRIES-1:0] valid,
  input reg_t      [RFC_SLOTS-1:0][ENTRIES-1:0] tag,
  input logic      [RFC_SLOTS-1:0]              owner_valid,
  input warp_t     [RFC_SLOTS-1:0]              owner,
  input logic                                   flush_busy,
  input rfc_slot_t                              flush_slot,
  input logic      [    PORTS-1:0]              w_valid,
  input logic      [    PORTS-1:0]              w_write,
  input warp_t     [    PORTS-1:0]              w_warp,
  input logic      [    PORTS-1:0][        1:0] w_kind,
  input logic      [    PORTS-1:0]              w_victim_found,
  input logic      [          1:0]              write_capacity,
  input logic      [          1:0]              wr_valid,
  input logic      [  ISSUE_W-1:0]              issue_valid,
  input logic      [  ISSUE_W-1:0]              issue_ready,
  input issue_t    [  ISSUE_W-1:0]              issue_inst
);

  localparam logic [1:0] KIND_ALLOC = 2'd2;

  // A register has at most one entry in its slot
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_slot
    for (genvar a = 0; a < ENTRIES; a++) begin : g_a
      for (genvar b = a + 1; b < ENTRIES; b++) begin : g_b
        assert property (@(posedge clk) disable iff (!rst_n)
          !(valid[s][a] && valid[s][b] && tag[s][a] == tag[s][b]))
        else $error("aby_rfc: slot %0d holds one register twice", s);
      end
    end
    for (genvar t = s + 1; t < RFC_SLOTS; t++) begin : g_owner
      assert property (@(posedge clk) disable iff (!rst_n)
        !(owner_valid[s] && owner_valid[t] && owner[s] == owner[t]))
      else $error("aby_rfc: warp %0d owns two slots", owner[s]);
    end
  end

  // Write-queue ports are raised only with room, in port order
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_valid[0] -> write_capacity >= 2'd1) && (wr_valid[1] -> write_capacity >= 2'd2 && wr_valid[0]))
  else $error("aby_rfc: write-queue port raised without room");

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Six entries always leave a victim for four ports and one load at R
    assert property (@(posedge clk) disable iff (!rst_n)
      w_valid[p] && w_kind[p] == KIND_ALLOC |-> w_victim_found[p])
    else $error("aby_rfc: no victim for port %0d", p);

    // The scheduler flushes a slot only when its warp has no result in flight
    assert property (@(posedge clk) disable iff (!rst_n)
      !(w_write[p] && flush_busy && owner_valid[flush_slot] && owner[flush_slot] == w_warp[p]))
    else $error("aby_rfc: result of warp %0d arrived during its flush", w_warp[p]);
  end

  // Issue handshake
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_issue
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[i] && !issue_ready[i] |=> issue_valid[i] && $stable(
      issue_inst[i]
    ))
    else $error("aby_rfc: issue lane %0d changed while stalled", i);
  end

endmodule

bind aby_rfc aby_rfc_checker u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .valid         (valid),
  .tag           (tag),
  .owner_valid   (owner_valid),
  .owner         (owner),
  .flush_busy    (flush_busy),
  .flush_slot    (flush_slot),
  .w_valid       (w_valid),
  .w_write       (w_write),
  .w_warp        (w_warp),
  .w_kind        (w_kind),
  .w_victim_found(w_victim_found),
  .write_capacity(write_capacity),
  .wr_valid      (wr_valid),
  .issue_valid   (issue.valid),
  .issue_ready   (issue.ready),
  .issue_inst    (issue.inst)
);
