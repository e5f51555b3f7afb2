// RFC read stages R1 and R2 of each issue lane. R1 matches the sources of an
// issued instruction against its warp's slot and registers a hit entry or a
// miss per source, the entries to merge, the load's destination entry and the
// DEAD hint's entries, and the hit data read as it moves to R2. R2 makes the
// R-stage pushes, then in its first offered cycle applies the DEAD hint and
// the load's removal. Its offer, hits and data leave from registers.
module aby_rfc_rstage
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
           aby_issue_if.dst                                        issue,
           aby_operand_if.src                                      operand,
    input  logic            [RFC_SLOTS-1:0]                        owner_valid,
    input  warp_t           [RFC_SLOTS-1:0]                        owner,
    input  logic                                                   flush_busy,
    input  rfc_slot_t                                              flush_slot,
    input  logic                                                   flush_drop,
    input  logic                                                   flush_busy_next,
    input  rfc_slot_t                                              flush_slot_next,
    input  logic                                                   bypass,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                        valid,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                        pending,
    input  reg_t            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]       tag,
    input  mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]       dead,
    input  mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]       filled,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                        entry_change,
    input  logic            [  ISSUE_W-1:0]                        r2_wb_grant,
    input  warp_data_t      [  ISSUE_W-1:0][RFC_SOURCES-1:0]       r2_read,
    output logic            [  ISSUE_W-1:0]                        r1_valid,
    output logic            [  ISSUE_W-1:0]                        r2_valid,
    output issue_t          [  ISSUE_W-1:0]                        r2_inst,
    output logic            [  ISSUE_W-1:0]                        r2_act,
    output logic            [  ISSUE_W-1:0]                        r2_fire,
    output logic            [  ISSUE_W-1:0][RFC_SOURCES-1:0]       r2_src_en,
    output logic            [  ISSUE_W-1:0][RFC_SOURCES-1:0]       r2_hit,
    output rfc_entry_mask_t [  ISSUE_W-1:0][RFC_SOURCES-1:0]       r2_dead_entry,
    output rfc_entry_mask_t [  ISSUE_W-1:0]                        r2_dead_free,
    output rfc_entry_mask_t [  ISSUE_W-1:0]                        r2_merge_entry,
    output rfc_entry_mask_t [  ISSUE_W-1:0]                        r2_load_entry,
    output logic            [  ISSUE_W-1:0]                        r2_load_spill,
    output logic            [  ISSUE_W-1:0]                        r2_load,
    output logic            [  ISSUE_W-1:0]                        r2_wb_need,
    output rfc_entry_t      [  ISSUE_W-1:0]                        r2_wb_entry,
    output rfc_entry_mask_t [  ISSUE_W-1:0]                        r2_pin,
    output rfc_entry_mask_t [RFC_SLOTS-1:0]                        pin_next,
    output rfc_slot_t       [  ISSUE_W-1:0]                        r1_read_slot,
    output rfc_entry_mask_t [  ISSUE_W-1:0][RFC_SOURCES-1:0]       r1_read_entry
);

  localparam int unsigned ENTRIES = RFC_ENTRIES;
  localparam int unsigned SOURCES = RFC_SOURCES;

  // R1 stage: source match against the slot
  issue_t [ISSUE_W-1:0] r1_inst;
  logic [ISSUE_W-1:0] r1_move;
  logic [ISSUE_W-1:0] r1_older_r1;
  logic [ISSUE_W-1:0] r1_older_r2;
  logic [ISSUE_W-1:0] r1_slot_ok;
  rfc_entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r1_match;
  rfc_entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r1_hit_entry;
  rfc_entry_mask_t [ISSUE_W-1:0] r1_third;
  rfc_entry_mask_t [ISSUE_W-1:0] r1_cover;
  rfc_entry_mask_t [ISSUE_W-1:0] r1_merge_entry;
  rfc_entry_mask_t [ISSUE_W-1:0] r1_load_entry;
  logic [ISSUE_W-1:0] r1_load_spill;
  rfc_entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r1_dead_entry;
  rfc_entry_mask_t [ISSUE_W-1:0] r1_change;
  rfc_entry_mask_t [ISSUE_W-1:0] r1_hit_keep;
  reg_t [ISSUE_W-1:0][SOURCES-1:0] r1_src;
  logic [ISSUE_W-1:0][SOURCES-1:0] r1_src_en;

  // R2 stage: registered entries, offer and hit data
  rfc_entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r2_hit_entry;
  logic [ISSUE_W-1:0] r2_acted;
  logic [ISSUE_W-1:0] r2_offer;
  logic [ISSUE_W-1:0] r2_offer_next;
  logic [ISSUE_W-1:0] r2_valid_next;
  logic [ISSUE_W-1:0] r2_load_spill_next;
  rfc_entry_mask_t [ISSUE_W-1:0] r2_merge_next;
  issue_t [ISSUE_W-1:0] r2_inst_next;
  warp_data_t [ISSUE_W-1:0][SOURCES-1:0] r2_data;
  logic [ISSUE_W-1:0] r2_flush_wait;
  logic [ISSUE_W-1:0] r2_drop;
  rfc_entry_mask_t [ISSUE_W-1:0] r2_dead_named;

  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      r1_src[i] = {r1_inst[i].uop.rs3, r1_inst[i].uop.rs2, r1_inst[i].uop.rs1};
      r1_src_en[i] = {r1_inst[i].uop.rs3_en, r1_inst[i].uop.rs2_en, r1_inst[i].uop.rs1_en};
      r2_src_en[i] = {r2_inst[i].uop.rs3_en, r2_inst[i].uop.rs2_en, r2_inst[i].uop.rs1_en};
    end
  end

  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      rfc_slot_t s;
      rfc_entry_t e;
      logic owned;
      logic [RFC_SLOTS-1:0] slot_hot;
      s = r1_inst[i].slot;
      owned = 1'b0;
      for (int t = 0; t < RFC_SLOTS; t++) begin
        slot_hot[t] = s == rfc_slot_t'(t);
        owned = owned | (slot_hot[t] && owner_valid[t] && owner[t] == r1_inst[i].warp);
      end
      r1_slot_ok[i] = r1_inst[i].has_slot && owned && !bypass &&
                      !(flush_busy && flush_slot == s);

      // A source hits only when its entry holds every active thread. An entry
      // that holds some of them is merged into the MRF first.
      for (int k = 0; k < ENTRIES; k++) begin
        r1_cover[i][k] = (r1_inst[i].mask & ~filled[s][k]) == '0;
      end
      r1_merge_entry[i] = '0;
      for (int j = 0; j < SOURCES; j++) begin
        for (int k = 0; k < ENTRIES; k++) begin
          r1_match[i][j][k] = r1_slot_ok[i] && valid[s][k] && tag[s][k] == r1_src[i][j];
        end
      end
      r1_third[i] = r1_src_en[i][2] ? r1_match[i][2] : '0;

      // A load's destination entry leaves the RFC, written back first when it
      // holds live threads that the load does not overwrite, or when a lane
      // without a third read port must read it from the MRF
      for (int k = 0; k < ENTRIES; k++) begin
        r1_load_entry[i][k] = r1_slot_ok[i] && r1_inst[i].uop.unit == UNIT_LSU &&
                              r1_inst[i].uop.rd_en && valid[s][k] && tag[s][k] == r1_inst[i].uop.rd;
      end
      e = rfc_entry_index(r1_load_entry[i]);
      r1_load_spill[i] = (|r1_load_entry[i]) &&
                         (((filled[s][e] & ~dead[s][e] & ~r1_inst[i].mask) != '0) ||
                          (!RFC_THIRD_READ[i] && (r1_third[i] & r1_load_entry[i]) != '0));

      for (int j = 0; j < SOURCES; j++) begin
        if (j == 2 && !RFC_THIRD_READ[i]) begin
          r1_hit_entry[i][j] = '0;
          r1_merge_entry[i] = r1_merge_entry[i] | (r1_third[i] & ~r1_load_entry[i]);
        end else begin
          r1_hit_entry[i][j] = (r1_src_en[i][j] ? r1_match[i][j] : '0) & r1_cover[i];
          r1_merge_entry[i] = r1_merge_entry[i] | ((r1_src_en[i][j] ? r1_match[i][j] : '0) & ~r1_cover[i]);
        end
      end

      for (int j = 0; j < SOURCES; j++) begin
        r1_dead_entry[i][j] = (r1_inst[i].uop.dead && r1_inst[i].uop.dead_en[j]) ? r1_match[i][j] : '0;
      end

      // A source that hits a load's spilled destination, or an entry written
      // back for a third source the lane cannot read, reads the MRF after the
      // push, as it would have if the entry had left before R1
      r1_change[i] = entry_change[s];
      r1_hit_keep[i] = ~r1_change[i] & ~(r1_load_spill[i] ? r1_load_entry[i] : '0) &
                       ~(RFC_THIRD_READ[i] ? '0 : r1_third[i]);
    end
  end

  // A lane does not leave R1 while the other lane holds an older instruction
  // of its warp, so it matches after that instruction's removals and one warp
  // has at most one instruction in R2.
  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      r1_move[i] = r1_valid[i] && !r1_older_r1[i] && (!r1_older_r2[i] || r2_fire[ISSUE_W-1-i]) &&
                   (!r2_valid[i] || r2_fire[i]);
      issue.ready[i] = !r1_valid[i] || r1_move[i];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= '0;
      r1_older_r1 <= '0;
      r1_older_r2 <= '0;
    end else begin
      for (int i = 0; i < ISSUE_W; i++) begin
        int other;
        other = ISSUE_W - 1 - i;
        if (issue.valid[i] && issue.ready[i]) begin
          r1_valid[i] <= 1'b1;
          r1_older_r1[i] <= (other != i) && r1_valid[other] && !r1_move[other] &&
                            r1_inst[other].warp == issue.inst[i].warp;
          r1_older_r2[i] <= (other != i) &&
                            ((r1_move[other] && r1_inst[other].warp == issue.inst[i].warp) ||
                             (r2_valid[other] && !r2_fire[other] &&
                              r2_inst[other].warp == issue.inst[i].warp));
        end else begin
          if (r1_move[i]) begin
            r1_valid[i] <= 1'b0;
          end
          r1_older_r1[i] <= r1_older_r1[i] && !r1_move[other];
          r1_older_r2[i] <= (r1_older_r1[i] && r1_move[other]) || (r1_older_r2[i] && !r2_fire[other]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ISSUE_W; i++) begin
      if (issue.valid[i] && issue.ready[i]) begin
        r1_inst[i] <= issue.inst[i];
      end
    end
  end

  // R2 offers the instruction once its pushes are made, and its first offered
  // cycle acts on the entries.
  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      rfc_slot_t s;
      s = r2_inst[i].slot;
      r2_flush_wait[i] = r2_inst[i].has_slot && flush_busy && flush_slot == s;
      r2_drop[i] = r2_flush_wait[i] && flush_drop;
      r2_load[i] = r2_inst[i].uop.unit == UNIT_LSU && r2_inst[i].uop.rd_en;
      r2_wb_need[i] = r2_valid[i] && !r2_flush_wait[i] && (r2_load_spill[i] || (|r2_merge_entry[i]));
      r2_wb_entry[i] = r2_load_spill[i] ? rfc_entry_index(r2_load_entry[i]) :
                                          rfc_lowest_entry(r2_merge_entry[i]);

      operand.valid[i] = r2_offer[i];
      r2_act[i] = r2_offer[i] && !r2_acted[i];
      r2_fire[i] = r2_offer[i] && operand.ready[i];
      operand.hit[i] = r2_hit[i];

      r2_pin[i] = r2_merge_entry[i] | r2_load_entry[i];
      r2_dead_named[i] = '0;
      for (int j = 0; j < SOURCES; j++) begin
        r2_pin[i] = r2_pin[i] | r2_hit_entry[i][j] | r2_dead_entry[i][j];
        r2_dead_named[i] = r2_dead_named[i] | r2_dead_entry[i][j];
      end
      if (!r2_valid[i] || r2_acted[i]) begin
        r2_pin[i] = '0;
      end

      // DEAD frees an entry whose filled threads are then all dead
      for (int k = 0; k < ENTRIES; k++) begin
        r2_dead_free[i][k] = r2_act[i] && r2_dead_named[i][k] && !pending[s][k] &&
                             ((filled[s][k] & ~(dead[s][k] | r2_inst[i].mask)) == '0);
      end
    end
  end

  assign operand.inst = r2_inst;

  // Entries that R2 may pin in the next cycle: those R1 would bring along and
  // those R2 pins now. Leaving out R1's removals and R2's acts and pushes
  // keeps the offer and the grants off this path, and an entry kept for one
  // cycle too many only narrows the victim choice.
  always_comb begin
    pin_next = '0;
    for (int i = 0; i < ISSUE_W; i++) begin
      rfc_entry_mask_t r1_pin;
      r1_pin = r1_merge_entry[i] | r1_load_entry[i];
      for (int j = 0; j < SOURCES; j++) begin
        r1_pin = r1_pin | r1_hit_entry[i][j] | r1_dead_entry[i][j];
      end
      if (r1_valid[i]) begin
        pin_next[r1_inst[i].slot] = pin_next[r1_inst[i].slot] | r1_pin;
      end
      pin_next[r2_inst[i].slot] = pin_next[r2_inst[i].slot] | r2_pin[i];
    end
  end

  // R2 next state. The offer is registered from it, so it waits for the
  // flush state and the pushes of the next cycle as well.
  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      rfc_slot_t s;
      r2_valid_next[i] = r2_valid[i];
      r2_load_spill_next[i] = r2_load_spill[i];
      r2_merge_next[i] = r2_merge_entry[i];
      r2_inst_next[i] = r2_inst[i];
      if (r1_move[i]) begin
        // Entries allocated or cleared in this cycle no longer hold what R1 matched
        r2_valid_next[i] = 1'b1;
        r2_inst_next[i] = r1_inst[i];
        r2_merge_next[i] = r1_merge_entry[i] & ~r1_change[i];
        r2_load_spill_next[i] = r1_load_spill[i] && (r1_load_entry[i] & ~r1_change[i]) != '0;
      end else begin
        if (r2_fire[i]) begin
          r2_valid_next[i] = 1'b0;
        end
        // A dropped slot leaves R2 with misses only, unless it has acted
        if (r2_drop[i] && !r2_acted[i]) begin
          r2_merge_next[i] = '0;
          r2_load_spill_next[i] = 1'b0;
        end else if (r2_wb_grant[i]) begin
          if (r2_load_spill[i]) begin
            r2_load_spill_next[i] = 1'b0;
          end else begin
            r2_merge_next[i][r2_wb_entry[i]] = 1'b0;
          end
        end
      end
      s = r2_inst_next[i].slot;
      r2_offer_next[i] = r2_valid_next[i] && !r2_load_spill_next[i] && r2_merge_next[i] == '0 &&
                         !(r2_inst_next[i].has_slot && flush_busy_next && flush_slot_next == s);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r2_valid <= '0;
      r2_offer <= '0;
      r2_acted <= '0;
      r2_hit <= '0;
      r2_hit_entry <= '0;
      r2_merge_entry <= '0;
      r2_load_entry <= '0;
      r2_load_spill <= '0;
      r2_dead_entry <= '0;
    end else begin
      r2_valid <= r2_valid_next;
      r2_offer <= r2_offer_next;
      r2_load_spill <= r2_load_spill_next;
      r2_merge_entry <= r2_merge_next;
      for (int i = 0; i < ISSUE_W; i++) begin
        if (r1_move[i]) begin
          r2_acted[i] <= 1'b0;
          for (int j = 0; j < SOURCES; j++) begin
            r2_hit_entry[i][j] <= r1_read_entry[i][j];
            r2_hit[i][j] <= |r1_read_entry[i][j];
            r2_dead_entry[i][j] <= r1_dead_entry[i][j] & ~r1_change[i];
          end
          r2_load_entry[i] <= r1_load_entry[i] & ~r1_change[i];
        end else begin
          if (r2_fire[i]) begin
            r2_acted[i] <= 1'b0;
          end else if (r2_act[i]) begin
            r2_acted[i] <= 1'b1;
          end
          if (r2_drop[i] && !r2_acted[i]) begin
            r2_hit_entry[i] <= '0;
            r2_hit[i] <= '0;
            r2_dead_entry[i] <= '0;
            r2_load_entry[i] <= '0;
          end
        end
      end
    end
  end

  // The hit data is read in R1's last cycle, from the entries R1 keeps
  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      r1_read_slot[i] = r1_inst[i].slot;
      for (int j = 0; j < SOURCES; j++) begin
        r1_read_entry[i][j] = (r1_move[i] && (j != 2 || RFC_THIRD_READ[i])) ?
                              r1_hit_entry[i][j] & r1_hit_keep[i] : '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ISSUE_W; i++) begin
      if (r1_move[i]) begin
        r2_inst[i] <= r1_inst[i];
        r2_data[i] <= r2_read[i];
      end
    end
  end

  assign operand.data = r2_data;

endmodule
