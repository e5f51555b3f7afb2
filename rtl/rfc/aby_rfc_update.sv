// RFC entry updates of a cycle: slot assignment, flushes, R2 removals, DEAD
// hints and the hits and allocations of the W stage. Every data write of the
// W stage, hit or allocation, is registered here and lands in the slot data
// a cycle later through its port's one write path.
module aby_rfc_update
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input  logic                                                            clk,
    input  logic                                                            rst_n,
    input  logic                                                            assign_valid,
    input  rfc_slot_t                                                       assign_slot,
    input  logic                                                            flush_busy,
    input  rfc_slot_t                                                       flush_slot,
    input  logic                                                            flush_drop,
    input  logic                                                            flush_step,
    input  rfc_entry_t                                                      flush_entry,
    input  issue_t          [  ISSUE_W-1:0]                                 r2_inst,
    input  logic            [  ISSUE_W-1:0]                                 r2_act,
    input  logic            [  ISSUE_W-1:0]                                 r2_wb_grant,
    input  rfc_entry_t      [  ISSUE_W-1:0]                                 r2_wb_entry,
    input  rfc_entry_mask_t [  ISSUE_W-1:0]                                 r2_load_entry,
    input  rfc_entry_mask_t [  ISSUE_W-1:0]                                 r2_dead_free,
    input  rfc_entry_mask_t [  ISSUE_W-1:0][RFC_SOURCES-1:0]                r2_dead_entry,
    input  logic            [RFC_PORTS-1:0]                                 w_accept,
    input  rfc_slot_t       [RFC_PORTS-1:0]                                 w_slot,
    input  rfc_wb_kind_e    [RFC_PORTS-1:0]                                 w_kind,
    input  rfc_entry_mask_t [RFC_PORTS-1:0]                                 w_hit_entry,
    input  rfc_entry_t      [RFC_PORTS-1:0]                                 w_victim,
    input  logic            [RFC_PORTS-1:0]                                 w_last,
    input  mask_t           [RFC_PORTS-1:0]                                 w_threads,
    input  lane_data_t      [RFC_PORTS-1:0]                                 w_data,
    output rfc_entry_mask_t [RFC_SLOTS-1:0]                                 entry_clear,
    output rfc_entry_mask_t [RFC_SLOTS-1:0]                                 entry_alloc,
    output rfc_entry_mask_t [RFC_SLOTS-1:0]                                 entry_written,
    output rfc_entry_mask_t [RFC_SLOTS-1:0]                                 entry_last,
    output logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0][RFC_PORTS-1:0] entry_port,
    output mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]                dead_set,
    output logic            [RFC_SLOTS-1:0]                                 fifo_move,
    output rfc_entry_t      [RFC_SLOTS-1:0]                                 fifo_next,
    output rfc_entry_mask_t [RFC_SLOTS-1:0]                                 entry_change,
    output logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0][RFC_PORTS-1:0] late_port,
    output mask_t           [RFC_PORTS-1:0]                                 late_threads,
    output lane_data_t      [RFC_PORTS-1:0]                                 late_data
);

  localparam int unsigned ENTRIES = RFC_ENTRIES;
  localparam int unsigned PORTS = RFC_PORTS;
  localparam int unsigned SOURCES = RFC_SOURCES;

  always_comb begin
    rfc_entry_t e;
    e = '0;
    entry_clear = '0;
    entry_alloc = '0;
    entry_written = '0;
    entry_last = '0;
    entry_port = '0;
    dead_set = '0;
    fifo_move = '0;
    fifo_next = '0;

    for (int s = 0; s < RFC_SLOTS; s++) begin
      // Slot assignment and flush
      if (assign_valid && assign_slot == rfc_slot_t'(s)) begin
        entry_clear[s] = '1;
      end
      if (flush_busy && flush_slot == rfc_slot_t'(s)) begin
        if (flush_drop) begin
          entry_clear[s] = '1;
        end else if (flush_step) begin
          entry_clear[s][flush_entry] = 1'b1;
        end
      end

      // R2 pushes, load removals and DEAD hints
      for (int i = 0; i < ISSUE_W; i++) begin
        if (r2_inst[i].slot == rfc_slot_t'(s)) begin
          if (r2_wb_grant[i]) begin
            entry_clear[s][r2_wb_entry[i]] = 1'b1;
          end
          if (r2_act[i]) begin
            entry_clear[s] = entry_clear[s] | r2_load_entry[i] | r2_dead_free[i];
            for (int j = 0; j < SOURCES; j++) begin
              for (int k = 0; k < ENTRIES; k++) begin
                if (r2_dead_entry[i][j][k]) begin
                  dead_set[s][k] = dead_set[s][k] | r2_inst[i].mask;
                end
              end
            end
          end
        end
      end

      // W-stage hits and allocations
      for (int p = 0; p < PORTS; p++) begin
        if (w_accept[p] && w_slot[p] == rfc_slot_t'(s) &&
            (w_kind[p] == WB_HIT || w_kind[p] == WB_ALLOC)) begin
          e = (w_kind[p] == WB_HIT) ? rfc_entry_index(w_hit_entry[p]) : w_victim[p];
          entry_written[s][e] = 1'b1;
          entry_last[s][e] = w_last[p];
          entry_port[s][e][p] = 1'b1;
          if (w_kind[p] == WB_ALLOC) begin
            entry_alloc[s][e] = 1'b1;
            fifo_move[s] = 1'b1;
            fifo_next[s] = (e == rfc_entry_t'(ENTRIES - 1)) ? '0 : e + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < RFC_SLOTS; s++) begin
      entry_change[s] = entry_clear[s] | entry_alloc[s];
    end
  end

  // Data writes, one cycle late. A hit on an entry allocated in the cycle
  // before can only be the register's next beat, so it lands a cycle after
  // the allocation and never with it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_port <= '0;
    end else begin
      late_port <= entry_port;
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (w_accept[p] && (w_kind[p] == WB_HIT || w_kind[p] == WB_ALLOC)) begin
        late_threads[p] <= w_threads[p];
        late_data[p] <= w_data[p];
      end
    end
  end

endmodule
