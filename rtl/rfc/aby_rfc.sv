// Register file cache. The R stages (aby_rfc_rstage) match an instruction's
// sources at R1 and read the hit data at R2. At W (aby_rfc_wstage) every
// result is matched against the tags as they are then, and it updates an
// entry, replaces a victim or goes to the MRF write queue. A write-queue push
// is granted at W with its register, mask and cause, and its data follows
// from the push stage a cycle later, so an allocation's data also lands a
// cycle late, after the push stage has read the victim it replaces.
module aby_rfc
  import aby_pkg::*;
  import aby_rfc_pkg::*;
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
  localparam int unsigned PORTS = RFC_PORTS;
  localparam int unsigned LSU_PORT = int'(UNIT_LSU);
  localparam int unsigned SOURCES = RFC_SOURCES;
  localparam int unsigned WRITES = RFC_WRITES;
  localparam int unsigned WRITE_CNT_W = 2;
  localparam int unsigned WRITERS = 1 + ISSUE_W + PORTS;
  localparam int unsigned COUNT_BITS = RFC_COUNT_BITS;

  // Entry state
  rfc_entry_mask_t [RFC_SLOTS-1:0] valid;
  rfc_entry_mask_t [RFC_SLOTS-1:0] dirty;
  rfc_entry_mask_t [RFC_SLOTS-1:0] pending;
  reg_t [RFC_SLOTS-1:0][ENTRIES-1:0] tag;
  mask_t [RFC_SLOTS-1:0][ENTRIES-1:0] dead;
  mask_t [RFC_SLOTS-1:0][ENTRIES-1:0] filled;
  rfc_entry_mask_t [RFC_SLOTS-1:0][ENTRIES-1:0] rank_entry;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] rank_found;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] rank_valid;
  rfc_entry_mask_t [RFC_SLOTS-1:0] excluded;

  // Entry updates
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_clear;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_alloc;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_written;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_last;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_change;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0][PORTS-1:0] entry_port;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0][PORTS-1:0] hit_port;
  mask_t [RFC_SLOTS-1:0][ENTRIES-1:0] dead_set;
  logic [RFC_SLOTS-1:0] fifo_move;
  rfc_entry_t [RFC_SLOTS-1:0] fifo_next;

  // Slot ownership and flush walker
  logic [RFC_SLOTS-1:0] owner_valid;
  warp_t [RFC_SLOTS-1:0] owner;
  logic flush_busy;
  rfc_slot_t flush_slot;
  logic flush_drop;
  rfc_entry_t flush_index;
  logic flush_active;
  rfc_entry_t flush_entry;
  logic flush_need;
  logic flush_grant;
  logic flush_step;

  // R stages
  logic [ISSUE_W-1:0] r1_valid;
  logic [ISSUE_W-1:0] r2_valid;
  issue_t [ISSUE_W-1:0] r2_inst;
  logic [ISSUE_W-1:0] r2_act;
  logic [ISSUE_W-1:0] r2_fire;
  logic [ISSUE_W-1:0][SOURCES-1:0] r2_src_en;
  logic [ISSUE_W-1:0][SOURCES-1:0] r2_hit;
  rfc_entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r2_hit_entry;
  rfc_entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r2_dead_entry;
  rfc_entry_mask_t [ISSUE_W-1:0] r2_dead_free;
  rfc_entry_mask_t [ISSUE_W-1:0] r2_merge_entry;
  rfc_entry_mask_t [ISSUE_W-1:0] r2_load_entry;
  logic [ISSUE_W-1:0] r2_load_spill;
  logic [ISSUE_W-1:0] r2_load;
  logic [ISSUE_W-1:0] r2_wb_need;
  rfc_entry_t [ISSUE_W-1:0] r2_wb_entry;
  logic [ISSUE_W-1:0] r2_wb_grant;
  rfc_entry_mask_t [ISSUE_W-1:0] r2_pin;
  warp_data_t [ISSUE_W-1:0][SOURCES-1:0] r2_read;

  // W stage
  logic [PORTS-1:0] w_valid;
  warp_t [PORTS-1:0] w_warp;
  reg_t [PORTS-1:0] w_rd;
  logic [PORTS-1:0] w_rd_en;
  logic [PORTS-1:0] w_fma_acc;
  beat_t [PORTS-1:0] w_beat;
  logic [PORTS-1:0] w_last;
  lane_data_t [PORTS-1:0] w_data;
  seq_t [PORTS-1:0] w_seq;
  logic [PORTS-1:0] w_ready;
  logic [PORTS-1:0] w_write;
  logic [PORTS-1:0] w_slot_ok;
  rfc_slot_t [PORTS-1:0] w_slot;
  rfc_entry_mask_t [PORTS-1:0] w_hit_entry;
  rfc_wb_kind_e [PORTS-1:0] w_kind;
  mask_t [PORTS-1:0] w_threads;
  warp_data_t [PORTS-1:0] w_wide_data;
  logic [PORTS-1:0] w_victim_found;
  rfc_entry_t [PORTS-1:0] w_victim;
  rfc_entry_mask_t [PORTS-1:0] w_victim_entry;
  logic [PORTS-1:0] w_victim_valid;
  logic [PORTS-1:0] w_victim_dirty;
  reg_t [PORTS-1:0] w_victim_tag;
  mask_t [PORTS-1:0] w_victim_threads;
  logic [PORTS-1:0] w_grant;
  logic [PORTS-1:0] w_accept;

  // Write-queue ports
  logic [WRITE_CNT_W-1:0] write_capacity;
  logic [WRITES-1:0] wr_valid;
  warp_t [WRITES-1:0] wr_warp;
  reg_t [WRITES-1:0] wr_rd;
  beat_t [WRITES-1:0] wr_beat;
  lane_mask_t [WRITES-1:0] wr_mask;
  seq_t [WRITES-1:0] wr_seq;
  mrfwr_cause_e [WRITES-1:0] wr_cause;
  logic [WRITES-1:0] wr_from_entry;
  rfc_slot_t [WRITES-1:0] wr_slot;
  rfc_entry_t [WRITES-1:0] wr_entry;
  logic [WRITES-1:0][1:0] wr_port;

  // Push stage
  logic [WRITES-1:0] push_valid;
  logic [WRITES-1:0] push_from_entry;
  rfc_slot_t [WRITES-1:0] push_slot;
  rfc_entry_t [WRITES-1:0] push_entry;
  beat_t [WRITES-1:0] push_beat;
  lane_data_t [WRITES-1:0] push_result;
  lane_data_t [WRITES-1:0] push_data;

  // Late allocation writes
  logic [RFC_SLOTS-1:0][ENTRIES-1:0][PORTS-1:0] late_port;
  mask_t [PORTS-1:0] late_threads;
  lane_data_t [PORTS-1:0] late_data;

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

  // Parts
  aby_rfc_flush u_flush (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot),
      .flush_step (flush_step),
      .pending    (pending),
      .held_first (wb_lsu.valid && wb_lsu.global_load && !wb_lsu.last),
      .owner_valid(owner_valid),
      .owner      (owner),
      .flush_busy (flush_busy),
      .flush_slot (flush_slot),
      .flush_drop (flush_drop),
      .flush_index(flush_index)
  );

  aby_rfc_tags u_tags (
      .clk          (clk),
      .rst_n        (rst_n),
      .assign_valid (slot.assign_valid),
      .assign_slot  (slot.assign_slot),
      .entry_clear  (entry_clear),
      .entry_alloc  (entry_alloc),
      .entry_written(entry_written),
      .entry_last   (entry_last),
      .entry_port   (entry_port),
      .dead_set     (dead_set),
      .fifo_move    (fifo_move),
      .fifo_next    (fifo_next),
      .w_threads    (w_threads),
      .w_rd         (w_rd),
      .excluded     (excluded),
      .valid        (valid),
      .dirty        (dirty),
      .pending      (pending),
      .tag          (tag),
      .dead         (dead),
      .filled       (filled),
      .rank_entry   (rank_entry),
      .rank_found   (rank_found),
      .rank_valid   (rank_valid)
  );

  aby_rfc_rstage u_rstage (
      .clk           (clk),
      .rst_n         (rst_n),
      .issue         (issue),
      .operand       (operand),
      .owner_valid   (owner_valid),
      .owner         (owner),
      .flush_busy    (flush_busy),
      .flush_slot    (flush_slot),
      .flush_drop    (flush_drop),
      .bypass        (bypass),
      .valid         (valid),
      .pending       (pending),
      .tag           (tag),
      .dead          (dead),
      .filled        (filled),
      .entry_change  (entry_change),
      .r2_wb_grant   (r2_wb_grant),
      .r2_read       (r2_read),
      .r1_valid      (r1_valid),
      .r2_valid      (r2_valid),
      .r2_inst       (r2_inst),
      .r2_act        (r2_act),
      .r2_fire       (r2_fire),
      .r2_src_en     (r2_src_en),
      .r2_hit        (r2_hit),
      .r2_hit_entry  (r2_hit_entry),
      .r2_dead_entry (r2_dead_entry),
      .r2_dead_free  (r2_dead_free),
      .r2_merge_entry(r2_merge_entry),
      .r2_load_entry (r2_load_entry),
      .r2_load_spill (r2_load_spill),
      .r2_load       (r2_load),
      .r2_wb_need    (r2_wb_need),
      .r2_wb_entry   (r2_wb_entry),
      .r2_pin        (r2_pin)
  );

  aby_rfc_wstage u_wstage (
      .wb_alu          (wb_alu),
      .wb_fpu          (wb_fpu),
      .wb_div          (wb_div),
      .wb_lsu          (wb_lsu),
      .warp_killed     (ctx.warp_killed | slot.discard),
      .owner_valid     (owner_valid),
      .owner           (owner),
      .flush_busy      (flush_busy),
      .flush_slot      (flush_slot),
      .bypass          (bypass),
      .valid           (valid),
      .dirty           (dirty),
      .tag             (tag),
      .filled          (filled),
      .dead            (dead),
      .rank_entry      (rank_entry),
      .rank_found      (rank_found),
      .rank_valid      (rank_valid),
      .w_ready         (w_ready),
      .w_valid         (w_valid),
      .w_warp          (w_warp),
      .w_rd            (w_rd),
      .w_rd_en         (w_rd_en),
      .w_fma_acc       (w_fma_acc),
      .w_beat          (w_beat),
      .w_last          (w_last),
      .w_data          (w_data),
      .w_seq           (w_seq),
      .w_write         (w_write),
      .w_slot_ok       (w_slot_ok),
      .w_slot          (w_slot),
      .w_hit_entry     (w_hit_entry),
      .w_kind          (w_kind),
      .w_threads       (w_threads),
      .w_wide_data     (w_wide_data),
      .w_victim_found  (w_victim_found),
      .w_victim        (w_victim),
      .w_victim_entry  (w_victim_entry),
      .w_victim_valid  (w_victim_valid),
      .w_victim_dirty  (w_victim_dirty),
      .w_victim_tag    (w_victim_tag),
      .w_victim_threads(w_victim_threads)
  );

  aby_rfc_data u_data (
      .clk            (clk),
      .hit_port       (hit_port),
      .w_wide_data    (w_wide_data),
      .w_threads      (w_threads),
      .late_port      (late_port),
      .late_threads   (late_threads),
      .late_data      (late_data),
      .r2_act         (r2_act),
      .r2_inst        (r2_inst),
      .r2_hit_entry   (r2_hit_entry),
      .push_valid     (push_valid),
      .push_from_entry(push_from_entry),
      .push_slot      (push_slot),
      .push_entry     (push_entry),
      .push_beat      (push_beat),
      .push_result    (push_result),
      .r2_read        (r2_read),
      .push_data      (push_data)
  );

  // Victims never include an entry whose later beats are still to come or
  // one pinned by R2. The W stage itself skips entries hit in its cycle.
  always_comb begin
    for (int s = 0; s < RFC_SLOTS; s++) begin
      excluded[s] = pending[s];
      for (int i = 0; i < ISSUE_W; i++) begin
        excluded[s] = excluded[s] | ((r2_inst[i].slot == rfc_slot_t'(s)) ? r2_pin[i] : '0);
      end
    end
  end

  function automatic mask_t live_threads(rfc_slot_t s, rfc_entry_t e);
    return filled[s][e] & ~dead[s][e];
  endfunction

  // Write-queue arbitration. Writers in priority order are the flush walker,
  // the R2 pushes and the four ports. A writer that needs more room
  // than is left is refused, and later writers may still go.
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
  rfc_entry_t [WRITERS-1:0] writer_entry;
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

    // Entries leaving at R2 for a load or a merge
    for (int i = 0; i < ISSUE_W; i++) begin
      writer_need[1+i] = r2_wb_need[i];
      writer_demand[1+i] = 2'(BEATS);
      writer_from_entry[1+i] = 1'b1;
      writer_warp[1+i] = r2_inst[i].warp;
      writer_rd[1+i] = tag[r2_inst[i].slot][r2_wb_entry[i]];
      writer_threads[1+i] = live_threads(r2_inst[i].slot, r2_wb_entry[i]);
      writer_slot[1+i] = r2_inst[i].slot;
      writer_entry[1+i] = r2_wb_entry[i];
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
        writer_rd[w] = w_victim_tag[p];
        writer_threads[w] = w_victim_threads[p];
        writer_entry[w] = w_victim[p];
        writer_cause[w] = MRFWR_EVICT;
      end else begin
        writer_demand[w] = (w_kind[p] == WB_DIRECT) ? 2'd1 : 2'd0;
        writer_rd[w] = w_rd[p];
        writer_beat[w] = w_beat[p];
        writer_threads[w] = w_threads[p];
        writer_port[w] = 2'(p);
        writer_seq[w] = w_seq[p];
        if (p == LSU_PORT && wb_lsu.global_load) begin
          writer_cause[w] = MRFWR_LOAD;
        end else if (!w_slot_ok[p]) begin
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
        logic [RFC_COUNT_W-1:0] places;
        earlier = '0;
        for (int v = 0; v < w; v++) begin
          earlier[v] = writer_need[v] && writer_demand[v] != '0;
        end
        places = rfc_count_ones(earlier);
        writer_start[w] = places[1:0];
        writer_grant[w] = writer_need[w] &&
                          (writer_demand[w] == '0 || places < RFC_COUNT_W'(write_capacity));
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
    r2_wb_grant = writer_grant[1+:ISSUE_W];
    for (int p = 0; p < PORTS; p++) begin
      w_grant[p] = writer_grant[1+ISSUE_W+p];
      w_ready[p] = !w_valid[p] || w_grant[p];
    end
  end

  // Push stage. The queue takes the register at the grant and the data here,
  // one cycle later. Entries read here cannot have changed since the grant,
  // because allocations land late and freed entries are reallocated late too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= '0;
    end else begin
      push_valid <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < WRITES; q++) begin
      if (wr_valid[q]) begin
        push_from_entry[q] <= wr_from_entry[q];
        push_slot[q] <= wr_slot[q];
        push_entry[q] <= wr_entry[q];
        push_beat[q] <= wr_beat[q];
        push_result[q] <= w_data[wr_port[q]];
      end
    end
  end

  assign mrfwr0.valid = wr_valid[0];
  assign mrfwr0.warp = wr_warp[0];
  assign mrfwr0.rd = wr_rd[0];
  assign mrfwr0.beat = wr_beat[0];
  assign mrfwr0.mask = wr_mask[0];
  assign mrfwr0.data = push_data[0];
  assign mrfwr0.seq = wr_seq[0];
  assign mrfwr0.cause = wr_cause[0];
  assign mrfwr1.valid = wr_valid[1];
  assign mrfwr1.warp = wr_warp[1];
  assign mrfwr1.rd = wr_rd[1];
  assign mrfwr1.beat = wr_beat[1];
  assign mrfwr1.mask = wr_mask[1];
  assign mrfwr1.data = push_data[1];
  assign mrfwr1.seq = wr_seq[1];
  assign mrfwr1.cause = wr_cause[1];

  // Completion
  assign w_accept = w_valid & w_ready;

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      done.valid[p] = w_accept[p] && w_last[p];
      done.warp[p] = w_warp[p];
      done.rd[p] = w_rd[p];
      done.rd_en[p] = w_rd_en[p];
    end
  end

  // Entry updates
  always_comb begin
    rfc_entry_t e;
    e = '0;
    entry_clear = '0;
    entry_alloc = '0;
    entry_written = '0;
    entry_last = '0;
    entry_port = '0;
    hit_port = '0;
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

      for (int p = 0; p < PORTS; p++) begin
        if (w_accept[p] && w_slot[p] == rfc_slot_t'(s) &&
            (w_kind[p] == WB_HIT || w_kind[p] == WB_ALLOC)) begin
          e = (w_kind[p] == WB_HIT) ? rfc_entry_index(w_hit_entry[p]) : w_victim[p];
          entry_written[s][e] = 1'b1;
          entry_last[s][e] = w_last[p];
          entry_port[s][e][p] = 1'b1;
          hit_port[s][e][p] = w_kind[p] == WB_HIT;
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

  // Allocation data, one cycle late. Only a first beat allocates, so the
  // data sits in beat 0. A hit on the same entry in the landing cycle can only
  // be the register's next beat, which writes other threads.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_port <= '0;
    end else begin
      for (int s = 0; s < RFC_SLOTS; s++) begin
        for (int k = 0; k < ENTRIES; k++) begin
          late_port[s][k] <= entry_alloc[s][k] ? entry_port[s][k] : '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < PORTS; p++) begin
      if (w_accept[p] && w_kind[p] == WB_ALLOC) begin
        late_threads[p] <= w_threads[p];
        late_data[p] <= w_data[p];
      end
    end
  end

  // Counters. Every enabled source is one hit or one miss, and reads of warps
  // without a slot or under bypass are misses. An elided write is an entry
  // freed by a DEAD hint, which is pinned until then and so never a victim.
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
          hit_events[i*SOURCES+j]  <= r2_fire[i] && r2_src_en[i][j] && r2_hit[i][j];
          miss_events[i*SOURCES+j] <= r2_fire[i] && r2_src_en[i][j] && !r2_hit[i][j];
        end
        for (int k = 0; k < ENTRIES; k++) begin
          free_events[i*ENTRIES+k] <= r2_dead_free[i][k];
        end
      end
    end
  end

  assign count.rfc_hits = 3'(rfc_count_ones(hit_events));
  assign count.rfc_misses = 3'(rfc_count_ones(miss_events));
  assign count.elided = 3'(rfc_count_ones(free_events));

endmodule
