// RFC slot ownership of the scheduler. Slots are flushed one at a time, with
// a write-back for a demotion or a halt and a drop for an exit or a kill, and
// a free slot goes to a promoted warp or to an active warp that has none.
module aby_sched_slots
  import aby_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic             [    WARPS-1:0] is_active,
    input  logic             [    WARPS-1:0] exiting,
    input  logic             [    WARPS-1:0] demoting,
    input  logic             [    WARPS-1:0] has_slot,
    input  rfc_slot_t        [    WARPS-1:0] slot_of,
    input  logic             [    WARPS-1:0] flush_busy,
    input  logic             [    WARPS-1:0] short_idle,
    input  logic                             halt_flush,
    input  logic             [    WARPS-1:0] stopped,
    input  logic                             take_slot,
    input  warp_t                            slot_warp,
           aby_slot_if.sched                 slot,
    output logic             [RFC_SLOTS-1:0] slot_used,
    output warp_t            [RFC_SLOTS-1:0] slot_owner,
    output logic                             slot_free,
    output rfc_slot_t                        free_slot,
    output logic                             flush_valid_q,
    output rfc_slot_t                        flush_slot_q,
    output logic                             flush_next,
    output warp_t                            flush_pick,
    output warp_t                            flushed_warp
);

  function automatic warp_t first_warp(logic [WARPS-1:0] bits);
    return warp_onehot_index(warp_lowest(bits));
  endfunction

  // Lowest free slot
  always_comb begin
    slot_free = 1'b0;
    free_slot = '0;
    for (int s = RFC_SLOTS - 1; s >= 0; s--) begin
      if (!slot_used[s]) begin
        slot_free = 1'b1;
        free_slot = rfc_slot_t'(s);
      end
    end
  end

  // Slot flushes: demotion and halt write back, exit and kill drop. Every
  // cause of a flush already keeps the warp from issue in its request cycle.
  logic [WARPS-1:0] flush_request;
  logic             flush_drop_q;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      flush_request[w] = has_slot[w] && !flush_busy[w] && short_idle[w]
                       && ((is_active[w] && (demoting[w] || halt_flush))
                           || exiting[w]);
    end
  end

  assign flush_next   = (!flush_valid_q || slot.flush_ready) && (flush_request != '0);
  assign flush_pick   = first_warp(flush_request);
  assign flushed_warp = slot_owner[slot.flush_done_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_valid_q <= 1'b0;
    end else if (!flush_valid_q || slot.flush_ready) begin
      flush_valid_q <= flush_next;
    end
  end

  always_ff @(posedge clk) begin
    if (flush_next) begin
      flush_slot_q <= slot_of[flush_pick];
      flush_drop_q <= exiting[flush_pick];
    end
  end

  // A result that issued behind a faulting address check can reach W in the
  // cycle after the check, one cycle before warp_killed at the earliest. The
  // RFC drops results of a stopped warp, so none of them is written.
  assign slot.discard = stopped;

  assign slot.flush_valid = flush_valid_q;
  assign slot.flush_slot = flush_slot_q;
  assign slot.flush_drop = flush_drop_q;

  // Slot assignment
  logic      assign_valid_q;
  rfc_slot_t assign_slot_q;
  warp_t     assign_warp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      assign_valid_q <= 1'b0;
      slot_used <= '0;
    end else begin
      assign_valid_q <= take_slot;
      if (slot.flush_done) begin
        slot_used[slot.flush_done_slot] <= 1'b0;
      end
      if (take_slot) begin
        slot_used[free_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_slot) begin
      assign_slot_q <= free_slot;
      assign_warp_q <= slot_warp;
      slot_owner[free_slot] <= slot_warp;
    end
  end

  assign slot.assign_valid = assign_valid_q;
  assign slot.assign_slot  = assign_slot_q;
  assign slot.assign_warp  = assign_warp_q;

endmodule
