// Invariants of RFC slot ownership and the flush walker, bound into aby_rfc_flush
module aby_rfc_flush_checker
  import aby_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic      [RFC_SLOTS-1:0]   owner_valid,
    input warp_t     [RFC_SLOTS-1:0]   owner,
    input logic                        flush_busy,
    input logic                        flush_done
);

  // A warp owns at most one slot
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_slot
    for (genvar t = s + 1; t < RFC_SLOTS; t++) begin : g_owner
      assert property (@(posedge clk) disable iff (!rst_n)
        !(owner_valid[s] && owner_valid[t] && owner[s] == owner[t]))
      else $error("aby_rfc: warp %0d owns two slots", owner[s]);
    end
  end

  // The $past property below also skips the first edge after a reset, where
  // $past still returns the cycle that the reset cleared
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  // A flush ends with one done pulse
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
    flush_done |-> !flush_busy && $past(flush_busy))
  else $error("aby_rfc: flush done without a flush");

endmodule

bind aby_rfc_flush aby_rfc_flush_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .owner_valid(owner_valid),
    .owner      (owner),
    .flush_busy (flush_busy),
    .flush_done (slot.flush_done)
);
