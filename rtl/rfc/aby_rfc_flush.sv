// RFC slot ownership and the flush walker, which writes a demoted warp's dirty
// entries back one a cycle or drops a killed warp's slot at once
module aby_rfc_flush
  import aby_pkg::*;
#(
    parameter int unsigned ENTRIES = RFC_ENTRIES,
    parameter int unsigned ENTRY_W = $clog2(RFC_ENTRIES)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
           aby_slot_if.rfc                              slot,
    input  logic                                        flush_step,
    input  logic           [RFC_SLOTS-1:0][ENTRIES-1:0] pending,
    input  logic                                        held_first,
    output logic           [RFC_SLOTS-1:0]              owner_valid,
    output warp_t          [RFC_SLOTS-1:0]              owner,
    output logic                                        flush_busy,
    output rfc_slot_t                                   flush_slot,
    output logic                                        flush_drop,
    output logic           [  ENTRY_W-1:0]              flush_index,
    output logic                                        flush_busy_next,
    output rfc_slot_t                                   flush_slot_next
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid <= '0;
      owner <= '0;
      flush_busy <= 1'b0;
      flush_slot <= '0;
      flush_drop <= 1'b0;
      flush_index <= '0;
      slot.flush_done <= 1'b0;
      slot.flush_done_slot <= '0;
    end else begin
      slot.flush_done <= 1'b0;
      if (slot.assign_valid) begin
        owner_valid[slot.assign_slot] <= 1'b1;
        owner[slot.assign_slot] <= slot.assign_warp;
      end
      if (slot.flush_valid && slot.flush_ready) begin
        flush_busy  <= 1'b1;
        flush_slot  <= slot.flush_slot;
        flush_drop  <= slot.flush_drop;
        flush_index <= '0;
      end else if (flush_busy && (flush_drop || (flush_step && flush_index == ENTRY_W'(ENTRIES - 1)))) begin
        flush_busy <= 1'b0;
        owner_valid[flush_slot] <= 1'b0;
        slot.flush_done <= 1'b1;
        slot.flush_done_slot <= flush_slot;
      end else if (flush_step) begin
        flush_index <= flush_index + 1'b1;
      end
    end
  end

  // Walker state of the next cycle, for R2's registered offer
  always_comb begin
    flush_busy_next = flush_busy;
    flush_slot_next = flush_slot;
    if (slot.flush_valid && slot.flush_ready) begin
      flush_busy_next = 1'b1;
      flush_slot_next = slot.flush_slot;
    end else if (flush_busy && (flush_drop || (flush_step && flush_index == ENTRY_W'(ENTRIES - 1)))) begin
      flush_busy_next = 1'b0;
    end
  end

  // A write-back flush waits while the slot has an entry whose later beats are
  // still to come, and while a held global load offers its first beat, which
  // could allocate in the accepting cycle. Only a held load can be between its
  // beats then, and its second beat hits without queue room, so the wait is
  // short. Starting the walk earlier would split the register into two MRF
  // writes, and the MRF counts a register write only at its first beat.
  assign slot.flush_ready = !flush_busy && (slot.flush_drop || (pending[slot.flush_slot] == '0 && !held_first));

endmodule
