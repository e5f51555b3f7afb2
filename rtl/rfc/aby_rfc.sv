// Register file cache. The R stages (aby_rfc_rstage) match an instruction's
// sources at R1 and read the hit data at R2. Results wait in a small buffer
// per port, and at W (aby_rfc_wstage) each is matched against the tags as
// they are then and updates an entry, replaces a victim or goes to the MRF
// write queue. Write-queue pushes are granted at W and leave from registers a
// cycle later with their data a cycle after that, and every data write of W
// lands a cycle late, after the push stage has read the victim it replaces.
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
  rfc_entry_mask_t [RFC_SLOTS-1:0] pin_next;
  rfc_entry_mask_t [RFC_SLOTS-1:0] pinned;

  // Entry updates
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_clear;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_alloc;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_written;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_last;
  rfc_entry_mask_t [RFC_SLOTS-1:0] entry_change;
  logic [RFC_SLOTS-1:0][ENTRIES-1:0][PORTS-1:0] entry_port;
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
  rfc_entry_t flush_entry;
  logic flush_grant;
  logic flush_step;
  logic flush_busy_next;
  rfc_slot_t flush_slot_next;

  // R stages
  logic [ISSUE_W-1:0] r1_valid;
  logic [ISSUE_W-1:0] r2_valid;
  issue_t [ISSUE_W-1:0] r2_inst;
  logic [ISSUE_W-1:0] r2_act;
  logic [ISSUE_W-1:0] r2_fire;
  logic [ISSUE_W-1:0][SOURCES-1:0] r2_src_en;
  logic [ISSUE_W-1:0][SOURCES-1:0] r2_hit;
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
  rfc_slot_t [ISSUE_W-1:0] r1_read_slot;
  rfc_entry_mask_t [ISSUE_W-1:0][SOURCES-1:0] r1_read_entry;

  // Input buffers and W stage
  logic [PORTS-1:0] in_valid;
  rfc_result_t [PORTS-1:0] in_result;
  logic [PORTS-1:0] w_valid;
  warp_t [PORTS-1:0] w_warp;
  reg_t [PORTS-1:0] w_rd;
  logic [PORTS-1:0] w_rd_en;
  logic [PORTS-1:0] w_fma_acc;
  logic [PORTS-1:0] w_global_load;
  beat_t [PORTS-1:0] w_beat;
  logic [PORTS-1:0] w_last;
  lane_data_t [PORTS-1:0] w_data;
  seq_t [PORTS-1:0] w_seq;
  logic [PORTS-1:0] w_write;
  logic [PORTS-1:0] w_slot_ok;
  rfc_slot_t [PORTS-1:0] w_slot;
  rfc_entry_mask_t [PORTS-1:0] w_hit_entry;
  rfc_wb_kind_e [PORTS-1:0] w_kind;
  mask_t [PORTS-1:0] w_threads;
  logic [PORTS-1:0] w_victim_found;
  rfc_entry_t [PORTS-1:0] w_victim;
  rfc_entry_mask_t [PORTS-1:0] w_victim_entry;
  logic [PORTS-1:0] w_victim_valid;
  logic [PORTS-1:0] w_victim_dirty;
  reg_t [PORTS-1:0] w_victim_tag;
  mask_t [PORTS-1:0] w_victim_threads;
  logic [PORTS-1:0] w_grant;
  logic [PORTS-1:0] w_accept;

  // Write-queue ports and push stage
  logic [WRITES-1:0] wr_valid;
  mrfwr_cause_e [WRITES-1:0] wr_cause;
  logic [WRITES-1:0] wr_from_entry;
  rfc_slot_t [WRITES-1:0] wr_slot;
  rfc_entry_t [WRITES-1:0] wr_entry;
  logic [WRITES-1:0][1:0] wr_port;
  logic [WRITES-1:0] push_valid;
  logic [WRITES-1:0] push_from_entry;
  rfc_slot_t [WRITES-1:0] push_slot;
  rfc_entry_t [WRITES-1:0] push_entry;
  warp_data_t [WRITES-1:0] push_read;

  // Late data writes
  logic [RFC_SLOTS-1:0][ENTRIES-1:0][PORTS-1:0] late_port;
  mask_t [PORTS-1:0] late_threads;
  lane_data_t [PORTS-1:0] late_data;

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

  // Input buffers
  aby_rfc_wb_buffer u_buffer_alu (
      .clk       (clk),
      .rst_n     (rst_n),
      .wb        (wb_alu),
      .take      (w_accept[0]),
      .head_valid(in_valid[0]),
      .head      (in_result[0])
  );

  aby_rfc_wb_buffer u_buffer_fpu (
      .clk       (clk),
      .rst_n     (rst_n),
      .wb        (wb_fpu),
      .take      (w_accept[1]),
      .head_valid(in_valid[1]),
      .head      (in_result[1])
  );

  aby_rfc_wb_buffer u_buffer_div (
      .clk       (clk),
      .rst_n     (rst_n),
      .wb        (wb_div),
      .take      (w_accept[2]),
      .head_valid(in_valid[2]),
      .head      (in_result[2])
  );

  aby_rfc_wb_buffer #(
      .LONG(1'b1)
  ) u_buffer_lsu (
      .clk       (clk),
      .rst_n     (rst_n),
      .wb        (wb_lsu),
      .take      (w_accept[LSU_PORT]),
      .head_valid(in_valid[LSU_PORT]),
      .head      (in_result[LSU_PORT])
  );

  // Parts
  aby_rfc_flush u_flush (
      .clk        (clk),
      .rst_n      (rst_n),
      .slot       (slot),
      .flush_step (flush_step),
      .pending    (pending),
      .held_first (w_valid[LSU_PORT] && w_global_load[LSU_PORT] && !w_last[LSU_PORT]),
      .owner_valid(owner_valid),
      .owner      (owner),
      .flush_busy (flush_busy),
      .flush_slot (flush_slot),
      .flush_drop (flush_drop),
      .flush_index(flush_index),
      .flush_busy_next(flush_busy_next),
      .flush_slot_next(flush_slot_next)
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
      .flush_busy_next(flush_busy_next),
      .flush_slot_next(flush_slot_next),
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
      .r2_dead_entry (r2_dead_entry),
      .r2_dead_free  (r2_dead_free),
      .r2_merge_entry(r2_merge_entry),
      .r2_load_entry (r2_load_entry),
      .r2_load_spill (r2_load_spill),
      .r2_load       (r2_load),
      .r2_wb_need    (r2_wb_need),
      .r2_wb_entry   (r2_wb_entry),
      .r2_pin        (r2_pin),
      .pin_next      (pin_next),
      .r1_read_slot  (r1_read_slot),
      .r1_read_entry (r1_read_entry)
  );

  aby_rfc_wstage u_wstage (
      .in_valid        (in_valid),
      .in_result       (in_result),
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
      .w_valid         (w_valid),
      .w_warp          (w_warp),
      .w_rd            (w_rd),
      .w_rd_en         (w_rd_en),
      .w_fma_acc       (w_fma_acc),
      .w_global_load   (w_global_load),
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
      .w_victim_found  (w_victim_found),
      .w_victim        (w_victim),
      .w_victim_entry  (w_victim_entry),
      .w_victim_valid  (w_victim_valid),
      .w_victim_dirty  (w_victim_dirty),
      .w_victim_tag    (w_victim_tag),
      .w_victim_threads(w_victim_threads)
  );

  aby_rfc_queue u_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .mrfwr0          (mrfwr0),
      .mrfwr1          (mrfwr1),
      .owner           (owner),
      .flush_busy      (flush_busy),
      .flush_slot      (flush_slot),
      .flush_drop      (flush_drop),
      .flush_index     (flush_index),
      .valid           (valid),
      .dirty           (dirty),
      .tag             (tag),
      .dead            (dead),
      .filled          (filled),
      .r2_inst         (r2_inst),
      .r2_wb_need      (r2_wb_need),
      .r2_wb_entry     (r2_wb_entry),
      .w_valid         (w_valid),
      .w_warp          (w_warp),
      .w_rd            (w_rd),
      .w_beat          (w_beat),
      .w_seq           (w_seq),
      .w_fma_acc       (w_fma_acc),
      .w_global_load   (w_global_load),
      .w_data          (w_data),
      .w_slot_ok       (w_slot_ok),
      .w_slot          (w_slot),
      .w_kind          (w_kind),
      .w_threads       (w_threads),
      .w_victim_found  (w_victim_found),
      .w_victim        (w_victim),
      .w_victim_valid  (w_victim_valid),
      .w_victim_dirty  (w_victim_dirty),
      .w_victim_tag    (w_victim_tag),
      .w_victim_threads(w_victim_threads),
      .push_read       (push_read),
      .flush_grant     (flush_grant),
      .flush_step      (flush_step),
      .flush_entry     (flush_entry),
      .r2_wb_grant     (r2_wb_grant),
      .w_grant         (w_grant),
      .wr_valid        (wr_valid),
      .wr_from_entry   (wr_from_entry),
      .wr_slot         (wr_slot),
      .wr_entry        (wr_entry),
      .wr_port         (wr_port),
      .wr_cause        (wr_cause),
      .push_valid      (push_valid),
      .push_from_entry (push_from_entry),
      .push_slot       (push_slot),
      .push_entry      (push_entry)
  );

  aby_rfc_update u_update (
      .clk          (clk),
      .rst_n        (rst_n),
      .assign_valid (slot.assign_valid),
      .assign_slot  (slot.assign_slot),
      .flush_busy   (flush_busy),
      .flush_slot   (flush_slot),
      .flush_drop   (flush_drop),
      .flush_step   (flush_step),
      .flush_entry  (flush_entry),
      .r2_inst      (r2_inst),
      .r2_act       (r2_act),
      .r2_wb_grant  (r2_wb_grant),
      .r2_wb_entry  (r2_wb_entry),
      .r2_load_entry(r2_load_entry),
      .r2_dead_free (r2_dead_free),
      .r2_dead_entry(r2_dead_entry),
      .w_accept     (w_accept),
      .w_slot       (w_slot),
      .w_kind       (w_kind),
      .w_hit_entry  (w_hit_entry),
      .w_victim     (w_victim),
      .w_last       (w_last),
      .w_threads    (w_threads),
      .w_data       (w_data),
      .entry_clear  (entry_clear),
      .entry_alloc  (entry_alloc),
      .entry_written(entry_written),
      .entry_last   (entry_last),
      .entry_port   (entry_port),
      .dead_set     (dead_set),
      .fifo_move    (fifo_move),
      .fifo_next    (fifo_next),
      .entry_change (entry_change),
      .late_port    (late_port),
      .late_threads (late_threads),
      .late_data    (late_data)
  );

  aby_rfc_data u_data (
      .clk            (clk),
      .late_port      (late_port),
      .late_threads   (late_threads),
      .late_data      (late_data),
      .r1_read_slot   (r1_read_slot),
      .r1_read_entry  (r1_read_entry),
      .push_valid     (push_valid),
      .push_from_entry(push_from_entry),
      .push_slot      (push_slot),
      .push_entry     (push_entry),
      .r2_read        (r2_read),
      .push_read      (push_read)
  );

  // Victims never include an entry whose later beats are still to come or
  // one pinned by R2. The pins are registered a cycle ahead, so the ranking
  // starts from flops. The W stage itself skips entries hit in its cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pinned <= '0;
    end else begin
      pinned <= pin_next;
    end
  end

  assign excluded = pending | pinned;

  // Completion, registered toward the scheduler
  assign w_accept = w_valid & w_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done.valid <= '0;
    end else begin
      done.valid <= w_accept & w_last;
    end
  end

  always_ff @(posedge clk) begin
    done.warp  <= w_warp;
    done.rd    <= w_rd;
    done.rd_en <= w_rd_en;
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
