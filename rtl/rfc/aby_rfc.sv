// Register file cache, R and W stages. An entry holds the threads of one warp
// register that were written since it was allocated (its filled mask). At R we
// match the sources of each issued instruction against its warp's slot, send
// an entry to the MRF write queue when a source needs threads it does not hold,
// apply DEAD hints and remove the destination entry of a load. At W every
// result is matched against the tags as they are in that cycle. A hit updates
// the entry, a miss takes a FIFO victim and writes back its live threads, and
// any other result goes to the write queue, as do demotion flushes.
module aby_rfc
  import aby_pkg::*;
(
  input logic clk,
  input logic rst_n,
  aby_ctx_if.unit ctx,
  aby_issue_if.dst issue,
  aby_operand_if.src operand,
  aby_slot_if.rfc slot,
  aby_wb_if.wb wb_alu,
  aby_wb_if.wb wb_fpu,
  aby_wb_if.wb wb_div,
  aby_wb_if.wb wb_lsu,
  aby_done_if.wb done,
  aby_mrfwr_if.src mrfwr0,
  aby_mrfwr_if.src mrfwr1,
  aby_count_if.rfc count
);

  localparam int unsigned ENTRIES = RFC_ENTRIES;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned PORTS = 4;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned WRITES = 2;
  localparam int unsigned WRITE_CNT_W = 2;
  localparam int unsigned QUEUE_READ = ISSUE_W * SOURCES;
  localparam int unsigned READS = QUEUE_READ + WRITES;
  localparam int unsigned WRITERS = 1 + ISSUE_W + PORTS;
  localparam int unsigned ORDER = 2 * ENTRIES;
  localparam int unsigned COUNT_BITS = 12;
  localparam int unsigned COUNT_W = 4;

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef logic [ENTRIES-1:0] entry_mask_t;

  typedef enum logic [1:0] {
    WB_NONE,
    WB_HIT,
    WB_ALLOC,
    WB_DIRECT
  } wb_kind_e;

  function automatic entry_t lowest_entry(entry_mask_t entries);
    entry_t index;
    index = '0;
    for (int e = ENTRIES - 1; e >= 0; e--) begin
      if (entries[e]) begin
        index = entry_t'(e);
      end
    end
    return index;
  endfunction

  function automatic entry_t entry_index(entry_mask_t onehot);
    entry_t index;
    index = '0;
    for (int e = 0; e < ENTRIES; e++) begin
      index = index | (onehot[e] ? entry_t'(e) : '0);
    end
    return index;
  endfunction

  // Population count as a tree of three-bit sums, to keep the counts shallow
  function automatic logic [COUNT_W-1:0] count_ones(logic [COUNT_BITS-1:0] bits);
    logic [3:0][1:0] triple;
    for (int g = 0; g < 4; g++) begin
      triple[g] = 2'(bits[3*g]) + 2'(bits[3*g+1]) + 2'(bits[3*g+2]);
    end
    return (COUNT_W'(triple[0]) + COUNT_W'(triple[1])) + (COUNT_W'(triple[2]) + COUNT_W'(triple[3]));
  endfunction

  // Slot ownership and entries
  logic [RFC_SLOTS-1:0] owner_valid;
  warp_t [RFC_SLOTS-1:0] owner;
  entry_mask_t [RFC_SLOTS-1:0] valid;
  entry_mask_t [RFC_SLOTS-1:0] dirty;
  entry_mask_t [RFC_SLOTS-1:0] pending;
  reg_t [RFC_SLOTS-1:0][ENTRIES-1:0] tag;
  mask_t [RFC_SLOTS-1:0][ENTRIES-1:0] dead;
  mask_t [RFC_SLOTS-1:0][ENTRIES-1:0] filled;
  entry_t [RFC_SLOTS-1:0] fifo;

  // Flush walker
  logic flush_busy;
  rfc_slot_t flush_slot;
  logic flush_drop;
  entry_t flush_index;

  // Write-queue ports
  logic [WRITE_CNT_W-1:0] write_capacity;
  logic [WRITES-1:0] wr_valid;
  warp_t [WRITES-1:0] wr_warp;
  reg_t [WRITES-1:0] wr_rd;
  beat_t [WRITES-1:0] wr_beat;
  lane_mask_t [WRITES-1:0] wr_mask;
  lane_data_t [WRITES-1:0] wr_data;
  seq_t [WRITES-1:0] wr_seq;
  mrfwr_cause_e [WRITES-1:0] wr_cause;
  logic [WRITES-1:0] wr_from_entry;
  rfc_slot_t [WRITES-1:0] wr_slot;
  entry_t [WRITES-1:0] wr_entry;
  logic [WRITES-1:0][1:0] wr_port;

  assign write_capacity = mrfwr0.ready ? (mrfwr1.ready ? 2'd2 : 2'd1) : 2'd0;

  // The bypass bit changes only while no CTA is resident, so we take it a
  // cycle late. That keeps the port off the tag-match paths.
  logic bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass <= 1'b0;
    end else begin
      bypass <= ctx.rfc_bypass;
    end
  end

  // R stage
  logic [ISSUE_W-1:0] r_valid;
  issue_t [ISSUE_W-1:0] r_inst;
  logic [ISSUE_W-1:0] r_slot_ok;
  logic [ISSUE_W-1:0] r_flush_wait;
  logic [ISSUE_W-1:0][SOURCES-1:0] r_hit;
  entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r_match;
  entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r_hit_entry;
  entry_mask_t [ISSUE_W-1:0] r_cover;
  logic [ISSUE_W-1:0][RFC_SLOTS-1:0] r_slot_hot;
  entry_mask_t [ISSUE_W-1:0][RFC_SLOTS-1:0] r_slot_cover;
  entry_mask_t [ISSUE_W-1:0][SOURCES-1:0][RFC_SLOTS-1:0] r_slot_hit;
  entry_mask_t [ISSUE_W-1:0] r_merge_entry;
  logic [ISSUE_W-1:0] r_load;
  entry_mask_t [ISSUE_W-1:0] r_load_entry;
  logic [ISSUE_W-1:0] r_load_spill;
  logic [ISSUE_W-1:0] r_wb_need;
  entry_t [ISSUE_W-1:0] r_wb_entry;
  logic [ISSUE_W-1:0] r_wb_grant;
  entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r_dead_entry;
  entry_mask_t [ISSUE_W-1:0] r_dead_free;
  logic [ISSUE_W-1:0] r_fire;
  logic [ISSUE_W-1:0] r_behind;
  reg_t [ISSUE_W-1:0][SOURCES-1:0] r_src;
  logic [ISSUE_W-1:0][SOURCES-1:0] r_src_en;

  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      r_src[i] = {r_inst[i].uop.rs3, r_inst[i].uop.rs2, r_inst[i].uop.rs1};
      r_src_en[i] = {r_inst[i].uop.rs3_en, r_inst[i].uop.rs2_en, r_inst[i].uop.rs1_en};
    end
  end

  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      rfc_slot_t s;
      entry_t e;
      mask_t dead_threads;
      logic owned;
      s = r_inst[i].slot;
      owned = 1'b0;
      for (int t = 0; t < RFC_SLOTS; t++) begin
        r_slot_hot[i][t] = s == rfc_slot_t'(t);
        owned = owned | (r_slot_hot[i][t] && owner_valid[t] && owner[t] == r_inst[i].warp);
      end
      r_flush_wait[i] = r_inst[i].has_slot && flush_busy && flush_slot == s;
      r_slot_ok[i] = r_inst[i].has_slot && owned && !bypass && !r_flush_wait[i];

      // Source tag match. A source hits only when its entry holds every active
      // thread, and an entry that holds some of them is merged into the MRF first.
      // Every slot is compared at once and the slot picked after, which keeps
      // a slot select off the data read path.
      r_merge_entry[i] = '0;
      for (int k = 0; k < ENTRIES; k++) begin
        r_cover[i][k] = 1'b0;
        for (int t = 0; t < RFC_SLOTS; t++) begin
          r_slot_cover[i][t][k] = (r_inst[i].mask & ~filled[t][k]) == '0;
          r_cover[i][k] = r_cover[i][k] | (r_slot_hot[i][t] && r_slot_cover[i][t][k]);
        end
      end
      for (int j = 0; j < SOURCES; j++) begin
        for (int k = 0; k < ENTRIES; k++) begin
          logic matched;
          matched = 1'b0;
          for (int t = 0; t < RFC_SLOTS; t++) begin
            logic slot_match;
            slot_match = r_slot_hot[i][t] && valid[t][k] && tag[t][k] == r_src[i][j];
            r_slot_hit[i][j][t][k] = r_slot_ok[i] && slot_match && r_slot_cover[i][t][k];
            matched = matched | slot_match;
          end
          r_match[i][j][k] = r_slot_ok[i] && matched;
          r_hit_entry[i][j][k] = r_match[i][j][k] && r_cover[i][k];
          if (r_src_en[i][j] && r_match[i][j][k] && !r_cover[i][k]) begin
            r_merge_entry[i][k] = 1'b1;
          end
        end
        r_hit[i][j] = r_src_en[i][j] && (|r_hit_entry[i][j]);
        operand.hit[i][j] = r_hit[i][j];
      end

      // A load's destination entry leaves the RFC at R, written back first
      // when it holds live threads that the load does not overwrite
      r_load[i] = r_valid[i] && r_slot_ok[i] && r_inst[i].uop.unit == UNIT_LSU && r_inst[i].uop.rd_en;
      for (int k = 0; k < ENTRIES; k++) begin
        r_load_entry[i][k] = r_load[i] && valid[s][k] && tag[s][k] == r_inst[i].uop.rd;
      end
      e = entry_index(r_load_entry[i]);
      r_load_spill[i] = (|r_load_entry[i]) && ((filled[s][e] & ~dead[s][e] & ~r_inst[i].mask) != '0);

      // One write-back a cycle per lane, the load's entry first. A lane behind
      // an older instruction of its warp leaves the RFC alone until that fires.
      r_wb_need[i] = r_valid[i] && !r_behind[i] && (r_load_spill[i] || (|r_merge_entry[i]));
      r_wb_entry[i] = r_load_spill[i] ? e : lowest_entry(r_merge_entry[i]);

      // DEAD frees an entry whose filled threads are then all dead
      r_dead_free[i] = '0;
      for (int j = 0; j < SOURCES; j++) begin
        r_dead_entry[i][j] = (r_inst[i].uop.dead && r_inst[i].uop.dead_en[j]) ? r_match[i][j] : '0;
      end
      for (int k = 0; k < ENTRIES; k++) begin
        logic named;
        named = 1'b0;
        for (int j = 0; j < SOURCES; j++) begin
          named = named | r_dead_entry[i][j][k];
        end
        dead_threads = dead[s][k] | r_inst[i].mask;
        r_dead_free[i][k] = named && !pending[s][k] && ((filled[s][k] & ~dead_threads) == '0);
      end

      operand.valid[i] = r_valid[i] && !r_behind[i] && !r_flush_wait[i] && !r_wb_need[i];
      r_fire[i] = operand.valid[i] && operand.ready[i];
      issue.ready[i] = !r_valid[i] || r_fire[i];
    end
  end

  assign operand.inst = r_inst;

  // One warp can issue on lane 0 and then on lane 1 a cycle later, so a lane
  // that holds the younger instruction of a warp waits for the other lane.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid  <= '0;
      r_behind <= '0;
    end else begin
      for (int i = 0; i < ISSUE_W; i++) begin
        int other;
        other = ISSUE_W - 1 - i;
        if (issue.valid[i] && issue.ready[i]) begin
          r_valid[i] <= 1'b1;
          r_behind[i] <= (other != i) && r_valid[other] && !r_fire[other] &&
                         r_inst[other].warp == issue.inst[i].warp;
        end else if (r_fire[i]) begin
          r_valid[i] <= 1'b0;
        end else if (r_fire[other]) begin
          r_behind[i] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < ISSUE_W; i++) begin
      if (issue.valid[i] && issue.ready[i]) begin
        r_inst[i] <= issue.inst[i];
      end
    end
  end

  // W stage port gather
  logic [PORTS-1:0] w_valid;
  warp_t [PORTS-1:0] w_warp;
  reg_t [PORTS-1:0] w_rd;
  logic [PORTS-1:0] w_rd_en;
  logic [PORTS-1:0] w_wr_en;
  logic [PORTS-1:0] w_fma_acc;
  beat_t [PORTS-1:0] w_beat;
  logic [PORTS-1:0] w_last;
  mask_t [PORTS-1:0] w_mask;
  lane_data_t [PORTS-1:0] w_data;
  seq_t [PORTS-1:0] w_seq;
  logic [PORTS-1:0] w_ready;

  assign w_valid = {wb_lsu.valid, wb_div.valid, wb_fpu.valid, wb_alu.valid};
  assign w_warp = {wb_lsu.warp, wb_div.warp, wb_fpu.warp, wb_alu.warp};
  assign w_rd = {wb_lsu.rd, wb_div.rd, wb_fpu.rd, wb_alu.rd};
  assign w_rd_en = {wb_lsu.rd_en, wb_div.rd_en, wb_fpu.rd_en, wb_alu.rd_en};
  assign w_wr_en = {wb_lsu.wr_en, wb_div.wr_en, wb_fpu.wr_en, wb_alu.wr_en};
  assign w_fma_acc = {wb_lsu.fma_acc, wb_div.fma_acc, wb_fpu.fma_acc, wb_alu.fma_acc};
  assign w_beat = {wb_lsu.beat, wb_div.beat, wb_fpu.beat, wb_alu.beat};
  assign w_last = {wb_lsu.last, wb_div.last, wb_fpu.last, wb_alu.last};
  assign w_mask = {wb_lsu.mask, wb_div.mask, wb_fpu.mask, wb_alu.mask};
  assign w_data = {wb_lsu.data, wb_div.data, wb_fpu.data, wb_alu.data};
  assign w_seq = {wb_lsu.seq, wb_div.seq, wb_fpu.seq, wb_alu.seq};

  assign wb_alu.ready = w_ready[0];
  assign wb_fpu.ready = w_ready[1];
  assign wb_div.ready = w_ready[2];
  assign wb_lsu.ready = w_ready[3];

  // W stage match against the current tags. Owners are unique, so a result
  // matches at most one slot and the slot match stays one-hot.
  logic [PORTS-1:0] w_write;
  logic [PORTS-1:0] w_slot_ok;
  logic [PORTS-1:0][RFC_SLOTS-1:0] w_slot_match;
  rfc_slot_t [PORTS-1:0] w_slot;
  entry_mask_t [PORTS-1:0] w_hit_entry;
  lane_mask_t [PORTS-1:0] w_lanes;
  wb_kind_e [PORTS-1:0] w_kind;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      entry_mask_t tag_hit;
      w_write[p] = w_valid[p] && w_wr_en[p] && !ctx.warp_killed[w_warp[p]];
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

  // Result threads and data placed by beat
  mask_t [PORTS-1:0] w_threads;
  warp_data_t [PORTS-1:0] w_wide_data;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      w_threads[p]   = mask_t'(w_lanes[p]) << (int'(w_beat[p]) * LANES);
      w_wide_data[p] = warp_data_t'(w_data[p]) << (int'(w_beat[p]) * LANES * 32);
    end
  end

  // Victims never include an entry that another write or the R stage uses
  // this cycle, nor one whose later beats are still to come. An R lane holds
  // back one entry, the one it writes back or else its load's destination,
  // so that four allocations and two lanes always leave a victim.
  entry_mask_t [ISSUE_W-1:0] r_hold;
  entry_mask_t [RFC_SLOTS-1:0] excluded;

  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      r_hold[i] = r_wb_need[i] ? entry_mask_t'(1) << r_wb_entry[i] : r_load_entry[i];
    end
    for (int s = 0; s < RFC_SLOTS; s++) begin
      excluded[s] = pending[s];
      for (int p = 0; p < PORTS; p++) begin
        excluded[s] = excluded[s] | (w_slot_match[p][s] ? w_hit_entry[p] : '0);
      end
      for (int i = 0; i < ISSUE_W; i++) begin
        excluded[s] = excluded[s] | ((r_inst[i].slot == rfc_slot_t'(s)) ? r_hold[i] : '0);
      end
    end
  end

  // Victim candidates of each slot in the order they are taken: free entries
  // from the FIFO pointer on, then valid ones from the pointer on. The
  // candidate of rank r sits where r candidates lie before it.
  logic [RFC_SLOTS-1:0][ORDER-1:0] order;
  entry_mask_t [RFC_SLOTS-1:0][PORTS-1:0] rank_entry;
  logic [RFC_SLOTS-1:0][PORTS-1:0] rank_found;
  logic [RFC_SLOTS-1:0][PORTS-1:0] rank_valid;

  // One block per slot keeps the frontend's loop unrolling within its limit
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_victim
    always_comb begin
      logic [ORDER-1:0][PORTS-1:0] at_rank;
      order[s] = '0;
      for (int j = 0; j < ENTRIES; j++) begin
        for (int f = 0; f < ENTRIES; f++) begin
          order[s][j] = order[s][j] | (fifo[s] == entry_t'(f) &&
                        !excluded[s][(f+j)%ENTRIES] && !valid[s][(f+j)%ENTRIES]);
          order[s][ENTRIES+j] = order[s][ENTRIES+j] | (fifo[s] == entry_t'(f) &&
                                !excluded[s][(f+j)%ENTRIES] && valid[s][(f+j)%ENTRIES]);
        end
      end
      for (int j = 0; j < ORDER; j++) begin
        logic [ORDER-1:0] below;
        logic [COUNT_W-1:0] ahead;
        for (int v = 0; v < ORDER; v++) begin
          below[v] = v < j && order[s][v];
        end
        ahead = count_ones(below);
        for (int r = 0; r < PORTS; r++) begin
          at_rank[j][r] = order[s][j] && ahead == COUNT_W'(r);
        end
      end
      for (int r = 0; r < PORTS; r++) begin
        rank_entry[s][r] = '0;
        rank_found[s][r] = 1'b0;
        rank_valid[s][r] = 1'b0;
        for (int j = 0; j < ORDER; j++) begin
          rank_found[s][r] = rank_found[s][r] | at_rank[j][r];
          if (j >= ENTRIES) begin
            rank_valid[s][r] = rank_valid[s][r] | at_rank[j][r];
          end
          for (int f = 0; f < ENTRIES; f++) begin
            rank_entry[s][r][(f+j)%ENTRIES] = rank_entry[s][r][(f+j)%ENTRIES] |
                (at_rank[j][r] && fifo[s] == entry_t'(f));
          end
        end
      end
    end
  end

  // An allocation takes the candidate whose rank is the number of allocations
  // in its slot on lower ports. A lower port that is refused for room still
  // keeps its candidate, so no victim waits on another port's grant.
  logic [PORTS-1:0] w_victim_found;
  entry_t [PORTS-1:0] w_victim;
  entry_mask_t [PORTS-1:0] w_victim_entry;
  logic [PORTS-1:0] w_victim_valid;
  logic [PORTS-1:0] w_victim_dirty;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      logic [PORTS-1:0] lower;
      logic [COUNT_W-1:0] rank;
      lower = '0;
      for (int q = 0; q < p; q++) begin
        lower[q] = w_kind[q] == WB_ALLOC && w_slot_match[q] == w_slot_match[p];
      end
      rank = count_ones(COUNT_BITS'(lower));
      w_victim_entry[p] = '0;
      w_victim_found[p] = 1'b0;
      w_victim_valid[p] = 1'b0;
      w_victim_dirty[p] = 1'b0;
      for (int s = 0; s < RFC_SLOTS; s++) begin
        for (int r = 0; r < PORTS; r++) begin
          if (w_slot_match[p][s] && rank == COUNT_W'(r)) begin
            w_victim_entry[p] = w_victim_entry[p] | rank_entry[s][r];
            w_victim_found[p] = w_victim_found[p] | rank_found[s][r];
            w_victim_valid[p] = w_victim_valid[p] | rank_valid[s][r];
            w_victim_dirty[p] = w_victim_dirty[p] | (|(rank_entry[s][r] & dirty[s]));
          end
        end
      end
      w_victim[p] = entry_index(w_victim_entry[p]);
    end
  end

  function automatic mask_t live_threads(rfc_slot_t s, entry_t e);
    return filled[s][e] & ~dead[s][e];
  endfunction

  // Write-queue arbitration. Writers in priority order are the flush walker,
  // the write-backs at R and the four ports. A writer that needs more room
  // than is left is refused, and later writers may still go.
  logic flush_active;
  entry_t flush_entry;
  logic flush_need;
  logic flush_grant;
  logic flush_step;
  logic [PORTS-1:0] w_grant;
  entry_mask_t [RFC_SLOTS-1:0] taken;

  logic [WRITERS-1:0] writer_need;
  logic [WRITERS-1:0][1:0] writer_demand;
  logic [WRITERS-1:0] writer_grant;
  logic [WRITERS-1:0][1:0] writer_start;
  logic [WRITERS-1:0] writer_from_entry;
  warp_t [WRITERS-1:0] writer_warp;
  reg_t [WRITERS-1:0] writer_rd;
  beat_t [WRITERS-1:0] writer_beat;
  mask_t [WRITERS-1:0] writer_threads;
  rfc_slot_t [WRITERS-1:0] writer_slot;
  entry_t [WRITERS-1:0] writer_entry;
  logic [WRITERS-1:0][1:0] writer_port;
  seq_t [WRITERS-1:0] writer_seq;
  mrfwr_cause_e [WRITERS-1:0] writer_cause;

  always_comb begin
    flush_active = flush_busy && !flush_drop;
    flush_entry = flush_index;
    flush_need = flush_active && valid[flush_slot][flush_entry] && dirty[flush_slot][flush_entry];

    writer_need = '0;
    writer_demand = '0;
    writer_from_entry = '0;
    writer_warp = '0;
    writer_rd = '0;
    writer_beat = '0;
    writer_threads = '0;
    writer_slot = '0;
    writer_entry = '0;
    writer_port = '0;
    writer_seq = '0;
    writer_cause = {WRITERS{MRFWR_FLUSH}};

    // Flush walker, one entry per cycle
    writer_need[0] = flush_need;
    writer_demand[0] = 2'(BEATS);
    writer_from_entry[0] = 1'b1;
    writer_warp[0] = owner[flush_slot];
    writer_rd[0] = tag[flush_slot][flush_entry];
    writer_threads[0] = live_threads(flush_slot, flush_entry);
    writer_slot[0] = flush_slot;
    writer_entry[0] = flush_entry;

    // Entries leaving at R for a load or a merge
    for (int i = 0; i < ISSUE_W; i++) begin
      writer_need[1+i] = r_wb_need[i];
      writer_demand[1+i] = 2'(BEATS);
      writer_from_entry[1+i] = 1'b1;
      writer_warp[1+i] = r_inst[i].warp;
      writer_rd[1+i] = tag[r_inst[i].slot][r_wb_entry[i]];
      writer_threads[1+i] = live_threads(r_inst[i].slot, r_wb_entry[i]);
      writer_slot[1+i] = r_inst[i].slot;
      writer_entry[1+i] = r_wb_entry[i];
      writer_cause[1+i] = MRFWR_SPILL;
    end

    // Results: a dirty victim is written back, a direct write takes one beat
    for (int p = 0; p < PORTS; p++) begin
      int w;
      w = 1 + ISSUE_W + p;
      writer_need[w] = w_valid[p] && (w_kind[p] != WB_ALLOC || w_victim_found[p]);
      writer_warp[w] = w_warp[p];
      writer_slot[w] = w_slot[p];
      if (w_kind[p] == WB_ALLOC) begin
        writer_demand[w] = (w_victim_valid[p] && w_victim_dirty[p]) ? 2'(BEATS) : 2'd0;
        writer_from_entry[w] = 1'b1;
        writer_rd[w] = tag[w_slot[p]][w_victim[p]];
        writer_threads[w] = live_threads(w_slot[p], w_victim[p]);
        writer_entry[w] = w_victim[p];
        writer_cause[w] = MRFWR_EVICT;
      end else begin
        writer_demand[w] = (w_kind[p] == WB_DIRECT) ? 2'd1 : 2'd0;
        writer_rd[w] = w_rd[p];
        writer_beat[w] = w_beat[p];
        writer_threads[w] = w_threads[p];
        writer_port[w] = 2'(p);
        writer_seq[w] = w_seq[p];
        if (!w_slot_ok[p]) begin
          writer_cause[w] = MRFWR_UNCACHED;
        end else if (w_fma_acc[p]) begin
          writer_cause[w] = MRFWR_ACCUM;
        end else begin
          writer_cause[w] = MRFWR_PARTIAL;
        end
      end
    end
  end

  // With one beat a writer needs one place or none, so a writer goes when
  // fewer earlier writers need a place than there is room. With two beats an
  // entry needs both places, and the writers are granted one after another.
  always_comb begin
    writer_grant = '0;
    writer_start = '0;
    if (BEATS == 1) begin
      for (int w = 0; w < WRITERS; w++) begin
        logic [COUNT_BITS-1:0] earlier;
        logic [COUNT_W-1:0] places;
        earlier = '0;
        for (int v = 0; v < w; v++) begin
          earlier[v] = writer_need[v] && writer_demand[v] != '0;
        end
        places = count_ones(earlier);
        writer_start[w] = places[1:0];
        writer_grant[w] = writer_need[w] &&
                          (writer_demand[w] == '0 || places < COUNT_W'(write_capacity));
      end
    end else begin
      logic [1:0] used;
      used = '0;
      for (int w = 0; w < WRITERS; w++) begin
        writer_start[w] = used;
        if (writer_need[w] && {1'b0, used} + {1'b0, writer_demand[w]} <= {1'b0, write_capacity}) begin
          writer_grant[w] = 1'b1;
          used = used + writer_demand[w];
        end
      end
    end
  end

  // Write-queue ports from the granted writers
  always_comb begin
    wr_valid = '0;
    wr_warp = '0;
    wr_rd = '0;
    wr_beat = '0;
    wr_mask = '0;
    wr_seq = '0;
    wr_cause = {WRITES{MRFWR_FLUSH}};
    wr_from_entry = '0;
    wr_slot = '0;
    wr_entry = '0;
    wr_port = '0;
    for (int q = 0; q < WRITES; q++) begin
      for (int w = 0; w < WRITERS; w++) begin
        beat_t beat;
        beat = writer_from_entry[w] ? beat_t'(q - int'(writer_start[w])) : writer_beat[w];
        if (writer_grant[w] && int'(writer_start[w]) <= q &&
            q < int'(writer_start[w]) + int'(writer_demand[w])) begin
          wr_valid[q] = 1'b1;
          wr_warp[q] = wr_warp[q] | writer_warp[w];
          wr_rd[q] = wr_rd[q] | writer_rd[w];
          wr_beat[q] = wr_beat[q] | beat;
          wr_mask[q] = wr_mask[q] | beat_mask_slice(writer_threads[w], beat);
          wr_seq[q] = wr_seq[q] | writer_seq[w];
          wr_cause[q] = writer_cause[w];
          wr_from_entry[q] = wr_from_entry[q] | writer_from_entry[w];
          wr_slot[q] = wr_slot[q] | writer_slot[w];
          wr_entry[q] = wr_entry[q] | writer_entry[w];
          wr_port[q] = wr_port[q] | writer_port[w];
        end
      end
    end
  end

  always_comb begin
    flush_grant = writer_grant[0];
    flush_step = flush_active && (!flush_need || flush_grant);
    r_wb_grant = writer_grant[1+:ISSUE_W];
    taken = '0;
    for (int p = 0; p < PORTS; p++) begin
      w_grant[p] = writer_grant[1+ISSUE_W+p];
      w_ready[p] = !w_valid[p] || w_grant[p];
      for (int s = 0; s < RFC_SLOTS; s++) begin
        if (w_grant[p] && w_kind[p] == WB_ALLOC && w_slot_match[p][s]) begin
          taken[s] = taken[s] | w_victim_entry[p];
        end
      end
    end
  end

  assign mrfwr0.valid = wr_valid[0];
  assign mrfwr0.warp = wr_warp[0];
  assign mrfwr0.rd = wr_rd[0];
  assign mrfwr0.beat = wr_beat[0];
  assign mrfwr0.mask = wr_mask[0];
  assign mrfwr0.data = wr_data[0];
  assign mrfwr0.seq = wr_seq[0];
  assign mrfwr0.cause = wr_cause[0];
  assign mrfwr1.valid = wr_valid[1];
  assign mrfwr1.warp = wr_warp[1];
  assign mrfwr1.rd = wr_rd[1];
  assign mrfwr1.beat = wr_beat[1];
  assign mrfwr1.mask = wr_mask[1];
  assign mrfwr1.data = wr_data[1];
  assign mrfwr1.seq = wr_seq[1];
  assign mrfwr1.cause = wr_cause[1];

  // Completion
  logic [PORTS-1:0] w_accept;

  assign w_accept = w_valid & w_ready;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      done.valid[p] = w_accept[p] && w_last[p];
      done.warp[p] = w_warp[p];
      done.rd[p] = w_rd[p];
      done.rd_en[p] = w_rd_en[p];
    end
  end

  // Entry updates. Within a cycle a hit clears dead bits before a DEAD hint
  // sets them, and an allocation replaces everything.
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] entry_clear;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] entry_alloc;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] entry_written;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] entry_last;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0][PORTS-1:0] entry_port;
  mask_t [RFC_SLOTS-1:0][ENTRIES-1:0] dead_set;
  logic [RFC_SLOTS-1:0] fifo_move;
  entry_t [RFC_SLOTS-1:0] fifo_next;

  always_comb begin
    entry_t e;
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
      if (slot.assign_valid && slot.assign_slot == rfc_slot_t'(s)) begin
        entry_clear[s] = '1;
      end
      if (flush_busy && flush_slot == rfc_slot_t'(s)) begin
        if (flush_drop) begin
          entry_clear[s] = '1;
        end else if (flush_step) begin
          entry_clear[s][flush_entry] = 1'b1;
        end
      end

      for (int i = 0; i < ISSUE_W; i++) begin
        if (r_inst[i].slot == rfc_slot_t'(s)) begin
          if (r_wb_grant[i]) begin
            entry_clear[s][r_wb_entry[i]] = 1'b1;
          end
          if (r_fire[i]) begin
            entry_clear[s] = entry_clear[s] | r_load_entry[i] | r_dead_free[i];
            for (int j = 0; j < SOURCES; j++) begin
              for (int k = 0; k < ENTRIES; k++) begin
                if (r_dead_entry[i][j][k]) begin
                  dead_set[s][k] = dead_set[s][k] | r_inst[i].mask;
                end
              end
            end
          end
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        if (w_accept[p] && w_slot[p] == rfc_slot_t'(s) &&
            (w_kind[p] == WB_HIT || w_kind[p] == WB_ALLOC)) begin
          e = (w_kind[p] == WB_HIT) ? entry_index(w_hit_entry[p]) : w_victim[p];
          entry_written[s][e] = 1'b1;
          entry_last[s][e] = w_last[p];
          entry_port[s][e][p] = 1'b1;
          if (w_kind[p] == WB_ALLOC) begin
            entry_alloc[s][e] = 1'b1;
            fifo_move[s] = 1'b1;
            fifo_next[s] = (e == entry_t'(ENTRIES - 1)) ? '0 : e + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= '0;
      dirty <= '0;
      pending <= '0;
      fifo <= '0;
    end else begin
      for (int s = 0; s < RFC_SLOTS; s++) begin
        for (int k = 0; k < ENTRIES; k++) begin
          if (entry_clear[s][k]) begin
            valid[s][k]   <= 1'b0;
            pending[s][k] <= 1'b0;
          end
          if (entry_written[s][k]) begin
            dirty[s][k]   <= 1'b1;
            pending[s][k] <= !entry_last[s][k];
          end
          if (entry_alloc[s][k]) begin
            valid[s][k] <= 1'b1;
          end
        end
        if (fifo_move[s]) begin
          fifo[s] <= fifo_next[s];
        end
        if (slot.assign_valid && slot.assign_slot == rfc_slot_t'(s)) begin
          fifo[s] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < RFC_SLOTS; s++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        mask_t written_threads;
        written_threads = '0;
        for (int p = 0; p < PORTS; p++) begin
          if (entry_port[s][k][p]) begin
            written_threads = written_threads | w_threads[p];
            if (entry_alloc[s][k]) begin
              tag[s][k] <= w_rd[p];
            end
          end
        end
        if (entry_alloc[s][k]) begin
          dead[s][k]   <= '0;
          filled[s][k] <= written_threads;
        end else begin
          dead[s][k]   <= (dead[s][k] & ~written_threads) | dead_set[s][k];
          filled[s][k] <= filled[s][k] | written_threads;
        end
      end
    end
  end

  // Slot data. Each slot selects the entry of every read port aimed at it, and
  // the unit ORs the eight results. The write-queue ports read the entry they
  // send, so flushes, write-backs at R and victims share two read ports.
  logic [RFC_SLOTS-1:0][READS-1:0][ENTRIES-1:0] read_select;
  warp_data_t [RFC_SLOTS-1:0][READS-1:0] slot_read;
  warp_data_t [READS-1:0] read_data;

  always_comb begin
    read_select = '0;
    for (int s = 0; s < RFC_SLOTS; s++) begin
      for (int i = 0; i < ISSUE_W; i++) begin
        for (int j = 0; j < SOURCES; j++) begin
          read_select[s][i*SOURCES+j] = r_slot_hit[i][j][s];
        end
      end
      for (int q = 0; q < WRITES; q++) begin
        if (wr_from_entry[q] && wr_slot[q] == rfc_slot_t'(s)) begin
          read_select[s][QUEUE_READ+q][wr_entry[q]] = 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_slot
    aby_rfc_slot_data #(
        .ENTRIES(ENTRIES),
        .PORTS  (PORTS),
        .READS  (READS)
    ) u_data (
        .clk          (clk),
        .write_port   (entry_port[s]),
        .write_data   (w_wide_data),
        .write_threads(w_threads),
        .read_select  (read_select[s]),
        .read_data    (slot_read[s])
    );
  end

  always_comb begin
    for (int r = 0; r < READS; r++) begin
      read_data[r] = '0;
      for (int s = 0; s < RFC_SLOTS; s++) begin
        read_data[r] = read_data[r] | slot_read[s][r];
      end
    end
    for (int i = 0; i < ISSUE_W; i++) begin
      for (int j = 0; j < SOURCES; j++) begin
        operand.data[i][j] = read_data[i*SOURCES+j];
      end
    end
    for (int q = 0; q < WRITES; q++) begin
      if (wr_from_entry[q]) begin
        wr_data[q] = beat_data_slice(read_data[QUEUE_READ+q], wr_beat[q]);
      end else begin
        wr_data[q] = w_data[wr_port[q]];
      end
    end
  end

  // Slot ownership and flush walker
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
      end else if (flush_busy && (flush_drop || (flush_step && flush_index == entry_t'(ENTRIES - 1)))) begin
        flush_busy <= 1'b0;
        owner_valid[flush_slot] <= 1'b0;
        slot.flush_done <= 1'b1;
        slot.flush_done_slot <= flush_slot;
      end else if (flush_step) begin
        flush_index <= flush_index + 1'b1;
      end
    end
  end

  assign slot.flush_ready = !flush_busy;

  // Counters. Every enabled source is one hit or one miss, and reads of warps
  // without a slot or under bypass are misses. An elided write is an entry
  // freed by a DEAD hint, unless a result takes it as a victim in that cycle.
  // The events are registered and counted a cycle late, which keeps the port
  // handshakes and the victim choice off the count outputs.
  logic [COUNT_BITS-1:0] hit_events;
  logic [COUNT_BITS-1:0] miss_events;
  logic [COUNT_BITS-1:0] free_events;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_events  <= '0;
      miss_events <= '0;
      free_events <= '0;
    end else begin
      hit_events  <= '0;
      miss_events <= '0;
      free_events <= '0;
      for (int i = 0; i < ISSUE_W; i++) begin
        for (int j = 0; j < SOURCES; j++) begin
          hit_events[i*SOURCES+j]  <= r_fire[i] && r_src_en[i][j] && r_hit[i][j];
          miss_events[i*SOURCES+j] <= r_fire[i] && r_src_en[i][j] && !r_hit[i][j];
        end
        for (int k = 0; k < ENTRIES; k++) begin
          free_events[i*ENTRIES+k] <= r_fire[i] && r_dead_free[i][k] && !taken[r_inst[i].slot][k];
        end
      end
    end
  end

  assign count.rfc_hits = 3'(count_ones(hit_events));
  assign count.rfc_misses = 3'(count_ones(miss_events));
  assign count.elided = 3'(count_ones(free_events));

endmodule
