// RFC write-back stage, fed by the input buffers of the four ports. Each
// result is matched against the tags as they are in its cycle, never against a match made at R, because one warp's results
// complete out of order. A hit updates its entry, a first beat that misses
// with a slot takes the victim of its rank in the slot, and anything else
// goes to the MRF write queue.
module aby_rfc_wstage
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input  logic            [RFC_PORTS-1:0]                       in_valid,
    input  rfc_result_t     [RFC_PORTS-1:0]                       in_result,
    input  logic            [    WARPS-1:0]                       warp_killed,
    input  logic            [RFC_SLOTS-1:0]                       owner_valid,
    input  warp_t           [RFC_SLOTS-1:0]                       owner,
    input  logic                                                  flush_busy,
    input  rfc_slot_t                                             flush_slot,
    input  logic                                                  bypass,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                       valid,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0]                       dirty,
    input  reg_t            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      tag,
    input  mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      filled,
    input  mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      dead,
    input  rfc_entry_mask_t [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      rank_entry,
    input  logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      rank_found,
    input  logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      rank_valid,
    output logic            [RFC_PORTS-1:0]                       w_valid,
    output warp_t           [RFC_PORTS-1:0]                       w_warp,
    output reg_t            [RFC_PORTS-1:0]                       w_rd,
    output logic            [RFC_PORTS-1:0]                       w_rd_en,
    output logic            [RFC_PORTS-1:0]                       w_fma_acc,
    output logic            [RFC_PORTS-1:0]                       w_global_load,
    output beat_t           [RFC_PORTS-1:0]                       w_beat,
    output logic            [RFC_PORTS-1:0]                       w_last,
    output lane_data_t      [RFC_PORTS-1:0]                       w_data,
    output seq_t            [RFC_PORTS-1:0]                       w_seq,
    output logic            [RFC_PORTS-1:0]                       w_write,
    output logic            [RFC_PORTS-1:0]                       w_slot_ok,
    output rfc_slot_t       [RFC_PORTS-1:0]                       w_slot,
    output rfc_entry_mask_t [RFC_PORTS-1:0]                       w_hit_entry,
    output rfc_wb_kind_e    [RFC_PORTS-1:0]                       w_kind,
    output mask_t           [RFC_PORTS-1:0]                       w_threads,
    output logic            [RFC_PORTS-1:0]                       w_victim_found,
    output rfc_entry_t      [RFC_PORTS-1:0]                       w_victim,
    output rfc_entry_mask_t [RFC_PORTS-1:0]                       w_victim_entry,
    output logic            [RFC_PORTS-1:0]                       w_victim_valid,
    output logic            [RFC_PORTS-1:0]                       w_victim_dirty,
    output reg_t            [RFC_PORTS-1:0]                       w_victim_tag,
    output mask_t           [RFC_PORTS-1:0]                       w_victim_threads
);

  localparam int unsigned ENTRIES = RFC_ENTRIES;
  localparam int unsigned PORTS = RFC_PORTS;

  // Port gather
  logic [PORTS-1:0][RFC_SLOTS-1:0] w_slot_match;
  logic [PORTS-1:0] w_wr_en;
  mask_t [PORTS-1:0] w_mask;
  lane_mask_t [PORTS-1:0] w_lanes;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      w_valid[p] = in_valid[p];
      w_warp[p] = in_result[p].warp;
      w_rd[p] = in_result[p].rd;
      w_rd_en[p] = in_result[p].rd_en;
      w_wr_en[p] = in_result[p].wr_en;
      w_fma_acc[p] = in_result[p].fma_acc;
      w_global_load[p] = in_result[p].global_load;
      w_beat[p] = in_result[p].beat;
      w_last[p] = in_result[p].last;
      w_mask[p] = in_result[p].mask;
      w_data[p] = in_result[p].data;
      w_seq[p] = in_result[p].seq;
    end
  end

  // Match against the current tags. Owners are unique, so a result matches
  // at most one slot and the slot match stays one-hot.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rfc_entry_mask_t tag_hit;
      w_write[p] = w_valid[p] && w_wr_en[p] && !warp_killed[w_warp[p]];
      w_slot[p] = '0;
      tag_hit = '0;
      for (int s = 0; s < RFC_SLOTS; s++) begin
        w_slot_match[p][s] = owner_valid[s] && owner[s] == w_warp[p] &&
                             !(flush_busy && flush_slot == rfc_slot_t'(s));
        w_slot[p] = w_slot[p] | (w_slot_match[p][s] ? rfc_slot_t'(s) : '0);
        for (int k = 0; k < ENTRIES; k++) begin
          tag_hit[k] = tag_hit[k] | (w_slot_match[p][s] && valid[s][k] && tag[s][k] == w_rd[p]);
        end
      end
      w_slot_ok[p] = (|w_slot_match[p]) && !bypass;
      w_hit_entry[p] = tag_hit & {ENTRIES{w_write[p] && w_slot_ok[p]}};
      w_lanes[p] = beat_mask_slice(w_mask[p], w_beat[p]);
      if (!w_write[p]) begin
        w_kind[p] = WB_NONE;
      end else if (|w_hit_entry[p]) begin
        w_kind[p] = WB_HIT;
      end else if (w_slot_ok[p] && !w_fma_acc[p] && w_beat[p] == '0) begin
        // Only a first beat allocates. A later beat that misses is queued
        // behind the write-back of its evicted entry, so the register stays whole.
        w_kind[p] = WB_ALLOC;
      end else begin
        w_kind[p] = WB_DIRECT;
      end
    end
  end

  // Result threads placed by beat
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      w_threads[p] = mask_t'(w_lanes[p]) << (int'(w_beat[p]) * LANES);
    end
  end

  // An allocation takes the usable candidate whose place among the usable
  // ones is the number of allocations in its slot on lower ports. A candidate
  // is usable unless a write of this cycle hits it. A lower port that is
  // refused for room still keeps its candidate, so no victim waits on another
  // port's grant. Ports of one warp share its slot, so the warp compare
  // stands in for the slot compare.
  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      rfc_entry_mask_t [ENTRIES-1:0] candidate;
      logic [ENTRIES-1:0] candidate_found;
      logic [ENTRIES-1:0] candidate_valid;
      logic [ENTRIES-1:0] usable;
      logic [ENTRIES-1:0] take;
      rfc_entry_mask_t slot_dirty;
      reg_t [ENTRIES-1:0] slot_tag;
      mask_t [ENTRIES-1:0] slot_live;
      rfc_entry_mask_t hit_now;
      logic [PORTS-1:0] lower;
      logic [RFC_COUNT_W-1:0] rank;

      // Candidates of the port's slot
      candidate = '0;
      candidate_found = '0;
      candidate_valid = '0;
      slot_dirty = '0;
      slot_tag = '0;
      slot_live = '0;
      for (int s = 0; s < RFC_SLOTS; s++) begin
        if (w_slot_match[p][s]) begin
          candidate = candidate | rank_entry[s];
          candidate_found = candidate_found | rank_found[s];
          candidate_valid = candidate_valid | rank_valid[s];
          slot_dirty = slot_dirty | dirty[s];
          for (int k = 0; k < ENTRIES; k++) begin
            slot_tag[k] = slot_tag[k] | tag[s][k];
            slot_live[k] = slot_live[k] | (filled[s][k] & ~dead[s][k]);
          end
        end
      end

      // Hits and lower allocations of the same slot
      hit_now = '0;
      lower = '0;
      for (int q = 0; q < PORTS; q++) begin
        if (w_warp[q] == w_warp[p]) begin
          hit_now = hit_now | w_hit_entry[q];
        end
        if (q < p) begin
          lower[q] = w_kind[q] == WB_ALLOC && w_warp[q] == w_warp[p];
        end
      end
      rank = rfc_count_ones(RFC_COUNT_BITS'(lower));

      for (int j = 0; j < ENTRIES; j++) begin
        usable[j] = candidate_found[j] && (candidate[j] & hit_now) == '0;
      end
      for (int j = 0; j < ENTRIES; j++) begin
        logic [ENTRIES-1:0] earlier;
        for (int v = 0; v < ENTRIES; v++) begin
          earlier[v] = v < j && usable[v];
        end
        take[j] = usable[j] && rfc_count_ones(RFC_COUNT_BITS'(earlier)) == rank;
      end

      w_victim_entry[p] = '0;
      w_victim_valid[p] = 1'b0;
      for (int j = 0; j < ENTRIES; j++) begin
        w_victim_entry[p] = w_victim_entry[p] | (take[j] ? candidate[j] : '0);
        w_victim_valid[p] = w_victim_valid[p] | (take[j] && candidate_valid[j]);
      end
      w_victim_found[p] = |take;
      w_victim_dirty[p] = |(w_victim_entry[p] & slot_dirty);
      w_victim[p] = rfc_entry_index(w_victim_entry[p]);

      // Victim's register and live threads by the one-hot entry
      w_victim_tag[p] = '0;
      w_victim_threads[p] = '0;
      for (int k = 0; k < ENTRIES; k++) begin
        if (w_victim_entry[p][k]) begin
          w_victim_tag[p] = w_victim_tag[p] | slot_tag[k];
          w_victim_threads[p] = w_victim_threads[p] | slot_live[k];
        end
      end
    end
  end

endmodule
