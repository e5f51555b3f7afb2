// Slot ownership and flush handshake of aby_sched_slots, bound into it
module aby_sched_slots_checker
  import aby_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic      [    WARPS-1:0] is_active,
    input logic      [    WARPS-1:0] exiting,
    input logic      [    WARPS-1:0] has_slot,
    input rfc_slot_t [    WARPS-1:0] slot_of,
    input logic      [RFC_SLOTS-1:0] slot_used,
    input logic                      flush_valid,
    input logic                      flush_ready,
    input rfc_slot_t                 flush_slot
);

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    assert property (@(posedge clk) disable iff (!rst_n)
      has_slot[w] |-> (is_active[w] || exiting[w]) && slot_used[slot_of[w]])
    else $error("sched: warp %0d holds slot %0d that is not in use", w, slot_of[w]);
  end

  // Each RFC slot in use has exactly one owner
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_rfc_slot
    int unsigned owners;

    always_comb begin
      owners = 0;
      for (int w = 0; w < WARPS; w++) begin
        if (has_slot[w] && slot_of[w] == rfc_slot_t'(s)) begin
          owners++;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) owners == (slot_used[s] ? 1 : 0))
    else $error("sched: slot %0d used %0d with %0d owners", s, slot_used[s], owners);
  end

  // Flush handshake
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_valid && !flush_ready |=> flush_valid && $stable(
      flush_slot
  ))
  else $error("sched: flush request dropped or changed");

endmodule

`ifndef SYNTHESIS
bind aby_sched_slots aby_sched_slots_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .is_active  (is_active),
    .exiting    (exiting),
    .has_slot   (has_slot),
    .slot_of    (slot_of),
    .slot_used  (slot_used),
    .flush_valid(slot.flush_valid),
    .flush_ready(slot.flush_ready),
    .flush_slot (slot.flush_slot)
);
`endif
