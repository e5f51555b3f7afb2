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
      if (onehot[e]) begin
        index = entry_t'(e);
      end
    end
    return index;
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
      s = r_inst[i].slot;
      r_flush_wait[i] = r_inst[i].has_slot && flush_busy && flush_slot == s;
      r_slot_ok[i] = r_inst[i].has_slot && owner_valid[s] && owner[s] == r_inst[i].warp &&
                     !bypass && !r_flush_wait[i];

      // Source tag match. A source hits only when its entry holds every active
      // thread, and an entry that holds some of them is merged into the MRF first.
      r_merge_entry[i] = '0;
      for (int k = 0; k < ENTRIES; k++) begin
        r_cover[i][k] = (r_inst[i].mask & ~filled[s][k]) == '0;
      end
      for (int j = 0; j < SOURCES; j++) begin
        for (int k = 0; k < ENTRIES; k++) begin
          r_match[i][j][k] = r_slot_ok[i] && valid[s][k] && tag[s][k] == r_src[i][j];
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

  // W stage match against the current tags
  logic [PORTS-1:0] w_write;
  logic [PORTS-1:0] w_slot_ok;
  rfc_slot_t [PORTS-1:0] w_slot;
  entry_mask_t [PORTS-1:0] w_hit_entry;
  lane_mask_t [PORTS-1:0] w_lanes;
  wb_kind_e [PORTS-1:0] w_kind;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      w_write[p] = w_valid[p] && w_wr_en[p] && !ctx.warp_killed[w_warp[p]];
      w_slot[p] = '0;
      w_slot_ok[p] = 1'b0;
      for (int s = 0; s < RFC_SLOTS; s++) begin
        if (owner_valid[s] && owner[s] == w_warp[p] && !(flush_busy && flush_slot == rfc_slot_t'(s))) begin
          w_slot[p] = rfc_slot_t'(s);
          w_slot_ok[p] = !bypass;
        end
      end
      for (int k = 0; k < ENTRIES; k++) begin
        w_hit_entry[p][k] = w_write[p] && w_slot_ok[p] && valid[w_slot[p]][k] &&
                            tag[w_slot[p]][k] == w_rd[p];
      end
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

  // Victims never include an entry that another write or the R stage uses
  // this cycle, nor one whose later beats are still to come. An R lane holds
  // back one entry, the one it writes back or else its load's destination,
  // so that four allocations and two lanes always leave a victim.
  entry_mask_t [RFC_SLOTS-1:0] excluded;

  always_comb begin
    for (int s = 0; s < RFC_SLOTS; s++) begin
      excluded[s] = pending[s];
      for (int p = 0; p < PORTS; p++) begin
        if (w_slot[p] == rfc_slot_t'(s)) begin
          excluded[s] = excluded[s] | w_hit_entry[p];
        end
      end
      for (int i = 0; i < ISSUE_W; i++) begin
        if (r_inst[i].slot == rfc_slot_t'(s)) begin
          if (r_wb_need[i]) begin
            excluded[s][r_wb_entry[i]] = 1'b1;
          end else begin
            excluded[s] = excluded[s] | r_load_entry[i];
          end
        end
      end
    end
  end

  function automatic mask_t live_threads(rfc_slot_t s, entry_t e);
    return filled[s][e] & ~dead[s][e];
  endfunction

  // Write-queue arbitration: flush walker, write-backs at R, then the ports
  logic flush_active;
  entry_t flush_entry;
  logic flush_need;
  logic flush_grant;
  logic flush_step;
  logic [PORTS-1:0] w_grant;
  logic [PORTS-1:0] w_victim_found;
  entry_t [PORTS-1:0] w_victim;
  logic [PORTS-1:0] w_victim_valid;
  entry_mask_t [RFC_SLOTS-1:0] taken;

  always_comb begin
    int used;
    int e;
    used = 0;
    e = 0;
    wr_valid = '0;
    wr_warp = '0;
    wr_rd = '0;
    wr_beat = '0;
    wr_mask = '0;
    wr_seq = '0;
    wr_from_entry = '0;
    wr_slot = '0;
    wr_entry = '0;
    wr_port = '0;
    taken = '0;
    w_grant = '0;
    w_ready = '0;

    // Flush walker, one entry per cycle
    flush_active = flush_busy && !flush_drop;
    flush_entry = flush_index;
    flush_need = flush_active && valid[flush_slot][flush_entry] && dirty[flush_slot][flush_entry];
    flush_grant = 1'b0;
    if (flush_need && (used + BEATS) <= int'(write_capacity)) begin
      flush_grant = 1'b1;
      for (int b = 0; b < BEATS; b++) begin
        wr_valid[used[0]] = 1'b1;
        wr_warp[used[0]] = owner[flush_slot];
        wr_rd[used[0]] = tag[flush_slot][flush_entry];
        wr_beat[used[0]] = beat_t'(b);
        wr_mask[used[0]] = beat_mask_slice(live_threads(flush_slot, flush_entry), beat_t'(b));
        wr_from_entry[used[0]] = 1'b1;
        wr_slot[used[0]] = flush_slot;
        wr_entry[used[0]] = flush_entry;
        used = used + 1;
      end
    end
    flush_step = flush_active && (!flush_need || flush_grant);

    // Entries leaving at R for a load or a merge
    r_wb_grant = '0;
    for (int i = 0; i < ISSUE_W; i++) begin
      rfc_slot_t s;
      s = r_inst[i].slot;
      if (r_wb_need[i] && (used + BEATS) <= int'(write_capacity)) begin
        r_wb_grant[i] = 1'b1;
        for (int b = 0; b < BEATS; b++) begin
          wr_valid[used[0]] = 1'b1;
          wr_warp[used[0]] = r_inst[i].warp;
          wr_rd[used[0]] = tag[s][r_wb_entry[i]];
          wr_beat[used[0]] = beat_t'(b);
          wr_mask[used[0]] = beat_mask_slice(live_threads(s, r_wb_entry[i]), beat_t'(b));
          wr_from_entry[used[0]] = 1'b1;
          wr_slot[used[0]] = s;
          wr_entry[used[0]] = r_wb_entry[i];
          used = used + 1;
        end
      end
    end

    // Results in port order, each allocation taking the next free victim
    for (int p = 0; p < PORTS; p++) begin
      rfc_slot_t s;
      int demand;
      s = w_slot[p];
      w_victim[p] = '0;
      w_victim_found[p] = 1'b0;
      w_victim_valid[p] = 1'b0;
      demand = 0;
      if (w_kind[p] == WB_ALLOC) begin
        // Free entries first, then the oldest in FIFO order
        for (int pass = 0; pass < 2; pass++) begin
          for (int k = 0; k < ENTRIES; k++) begin
            e = int'(fifo[s]) + k;
            if (e >= ENTRIES) begin
              e = e - ENTRIES;
            end
            if (!w_victim_found[p] && !excluded[s][e] && !taken[s][e] &&
                (valid[s][e] == (pass == 1))) begin
              w_victim_found[p] = 1'b1;
              w_victim[p] = entry_t'(e);
            end
          end
        end
        w_victim_valid[p] = valid[s][w_victim[p]];
        if (w_victim_valid[p] && dirty[s][w_victim[p]]) begin
          demand = BEATS;
        end
      end else if (w_kind[p] == WB_DIRECT) begin
        demand = 1;
      end
      w_grant[p] = w_valid[p] && (w_kind[p] != WB_ALLOC || w_victim_found[p]) &&
                   (used + demand) <= int'(write_capacity);
      if (w_grant[p]) begin
        if (w_kind[p] == WB_ALLOC) begin
          taken[s][w_victim[p]] = 1'b1;
          if (demand != 0) begin
            for (int b = 0; b < BEATS; b++) begin
              wr_valid[used[0]] = 1'b1;
              wr_warp[used[0]] = w_warp[p];
              wr_rd[used[0]] = tag[s][w_victim[p]];
              wr_beat[used[0]] = beat_t'(b);
              wr_mask[used[0]] = beat_mask_slice(live_threads(s, w_victim[p]), beat_t'(b));
              wr_from_entry[used[0]] = 1'b1;
              wr_slot[used[0]] = s;
              wr_entry[used[0]] = w_victim[p];
              used = used + 1;
            end
          end
        end else if (w_kind[p] == WB_DIRECT) begin
          wr_valid[used[0]] = 1'b1;
          wr_warp[used[0]] = w_warp[p];
          wr_rd[used[0]] = w_rd[p];
          wr_beat[used[0]] = w_beat[p];
          wr_mask[used[0]] = w_lanes[p];
          wr_port[used[0]] = 2'(p);
          wr_seq[used[0]] = w_seq[p];
          used = used + 1;
        end
      end
      w_ready[p] = !w_valid[p] || w_grant[p];
    end
  end

  assign mrfwr0.valid = wr_valid[0];
  assign mrfwr0.warp = wr_warp[0];
  assign mrfwr0.rd = wr_rd[0];
  assign mrfwr0.beat = wr_beat[0];
  assign mrfwr0.mask = wr_mask[0];
  assign mrfwr0.data = wr_data[0];
  assign mrfwr0.seq = wr_seq[0];
  assign mrfwr1.valid = wr_valid[1];
  assign mrfwr1.warp = wr_warp[1];
  assign mrfwr1.rd = wr_rd[1];
  assign mrfwr1.beat = wr_beat[1];
  assign mrfwr1.mask = wr_mask[1];
  assign mrfwr1.data = wr_data[1];
  assign mrfwr1.seq = wr_seq[1];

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
  mask_t [PORTS-1:0] w_threads;
  warp_data_t [PORTS-1:0] w_wide_data;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      w_threads[p]   = mask_t'(w_lanes[p]) << (int'(w_beat[p]) * LANES);
      w_wide_data[p] = warp_data_t'(w_data[p]) << (int'(w_beat[p]) * LANES * 32);
    end
  end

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
        if (r_inst[i].slot == rfc_slot_t'(s)) begin
          for (int j = 0; j < SOURCES; j++) begin
            read_select[s][i*SOURCES+j] = r_hit_entry[i][j];
          end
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
  always_comb begin
    count.rfc_hits = '0;
    count.rfc_misses = '0;
    count.elided = '0;
    for (int i = 0; i < ISSUE_W; i++) begin
      for (int j = 0; j < SOURCES; j++) begin
        if (r_fire[i] && r_src_en[i][j]) begin
          if (r_hit[i][j]) begin
            count.rfc_hits = count.rfc_hits + 1'b1;
          end else begin
            count.rfc_misses = count.rfc_misses + 1'b1;
          end
        end
      end
      for (int k = 0; k < ENTRIES; k++) begin
        if (r_fire[i] && r_dead_free[i][k] && !taken[r_inst[i].slot][k]) begin
          count.elided = count.elided + 1'b1;
        end
      end
    end
  end

endmodule
