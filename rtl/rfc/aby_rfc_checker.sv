// Invariants of the register file cache as a whole, bound into aby_rfc
module aby_rfc_checker
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic            [RFC_SLOTS-1:0]                       owner_valid,
    input warp_t           [RFC_SLOTS-1:0]                       owner,
    input logic                                                  flush_busy,
    input rfc_slot_t                                             flush_slot,
    input logic            [RFC_PORTS-1:0]                       w_valid,
    input logic            [RFC_PORTS-1:0]                       w_write,
    input warp_t           [RFC_PORTS-1:0]                       w_warp,
    input rfc_wb_kind_e    [RFC_PORTS-1:0]                       w_kind,
    input logic            [RFC_PORTS-1:0]                       w_victim_found,
    input logic            [RFC_WRITES-1:0]                      wr_valid,
    input logic            [  ISSUE_W-1:0]                       issue_valid,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       dirty,
    input mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      dead,
    input logic                                                  flush_start,
    input rfc_slot_t                                             flush_start_slot,
    input logic                                                  flush_start_drop,
    input logic                                                  flush_grant,
    input rfc_entry_t                                            flush_entry,
    input logic            [  ISSUE_W-1:0]                       r2_fire,
    input logic            [  ISSUE_W-1:0]                       r2_act,
    input logic            [  ISSUE_W-1:0]                       r2_load,
    input logic            [  ISSUE_W-1:0]                       r2_load_spill,
    input rfc_entry_mask_t [  ISSUE_W-1:0]                       r2_load_entry,
    input rfc_entry_mask_t [  ISSUE_W-1:0]                       r2_merge_entry,
    input logic            [  ISSUE_W-1:0]                       r2_wb_grant,
    input rfc_entry_mask_t [  ISSUE_W-1:0]                       r2_dead_free,
    input rfc_entry_mask_t [  ISSUE_W-1:0]                       r2_pin,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       pinned,
    input issue_t          [  ISSUE_W-1:0]                       r2_inst,
    input logic            [  ISSUE_W-1:0]                       r2_valid,
    input logic            [  ISSUE_W-1:0]                       r1_valid,
    input rfc_entry_mask_t [RFC_PORTS-1:0]                       w_hit_entry,
    input rfc_entry_mask_t [RFC_PORTS-1:0]                       w_victim_entry,
    input logic            [RFC_PORTS-1:0]                       w_grant,
    input rfc_slot_t       [RFC_PORTS-1:0]                       w_slot,
    input rfc_entry_t      [RFC_PORTS-1:0]                       w_victim,
    input logic            [RFC_PORTS-1:0]                       w_victim_valid,
    input logic                                                  lsu_global_load,
    input beat_t                                                 lsu_beat,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       valid,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       pending,
    input logic                                                  flush_done,
    input logic                                                  flush_drop_now,
    input rfc_slot_t                                             flush_done_slot,
    input logic            [RFC_WRITES-1:0][1:0]                 wr_port,
    input mrfwr_cause_e    [RFC_WRITES-1:0]                      wr_cause,
    input logic                                                  lsu_done,
    input warp_t                                                 lsu_done_warp,
    input logic                                                  bypass,
    input logic                                                  bypass_next,
    input logic            [RFC_WRITES-1:0]                      wr_from_entry,
    input rfc_slot_t       [RFC_WRITES-1:0]                      wr_slot,
    input rfc_entry_t      [RFC_WRITES-1:0]                      wr_entry,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       entry_written,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       entry_alloc,
    input logic            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0][RFC_PORTS-1:0] late_port,
    input logic            [RFC_PORTS-1:0]                       w_accept,
    input logic            [RFC_PORTS-1:0]                       w_last,
    input reg_t            [RFC_PORTS-1:0]                       w_rd,
    input logic            [RFC_PORTS-1:0]                       done_valid,
    input warp_t           [RFC_PORTS-1:0]                       done_warp,
    input reg_t            [RFC_PORTS-1:0]                       done_rd,
    input logic            [RFC_WRITES-1:0]                      push_valid,
    input logic            [RFC_WRITES-1:0]                      push_from_entry,
    input rfc_slot_t       [RFC_WRITES-1:0]                      push_slot,
    input rfc_entry_t      [RFC_WRITES-1:0]                      push_entry,
    input rfc_entry_t                                            flush_index
);

  localparam int unsigned ENTRIES = RFC_ENTRIES;
  localparam int unsigned PORTS = RFC_PORTS;
  localparam int unsigned LSU_PORT = int'(UNIT_LSU);

  // The push stage reads an entry a cycle after the grant, so no hit of the
  // grant cycle may write an entry being sent. Its data would land after the
  // read, and the entry would be gone.
  for (genvar q = 0; q < RFC_WRITES; q++) begin : g_push
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid[q] && wr_from_entry[q] |->
        !entry_written[wr_slot[q]][wr_entry[q]] || entry_alloc[wr_slot[q]][wr_entry[q]])
    else $error("aby_rfc: a hit wrote the entry that write-queue port %0d sends", q);
  end

  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_late
    for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
      // Late data lands on a valid entry from one port
      assert property (@(posedge clk) disable iff (!rst_n)
        late_port[s][k] != '0 |-> $onehot(late_port[s][k]) && valid[s][k])
      else $error("aby_rfc: late data landed on slot %0d entry %0d from no single valid write", s, k);

      // A write-back walk leaves every entry behind it empty
      assert property (@(posedge clk) disable iff (!rst_n)
        flush_busy && !flush_drop_now && flush_slot == rfc_slot_t'(s) && rfc_entry_t'(k) < flush_index
        |-> !valid[s][k] && late_port[s][k] == '0)
      else $error("aby_rfc: slot %0d entry %0d valid behind its flush walk", s, k);
    end
  end

  // The second property below also skips the first edge after a reset,
  // where $past still returns the cycle that the reset cleared. The first
  // needs no guard, because its $past reads the edge its attempt starts at.
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  // Completion reaches the scheduler from a register, one cycle after W
  for (genvar p = 0; p < PORTS; p++) begin : g_done
    assert property (@(posedge clk) disable iff (!rst_n)
      w_accept[p] && w_last[p] |=> done_valid[p] && done_warp[p] == $past(w_warp[p]) &&
        done_rd[p] == $past(w_rd[p]))
    else $error("aby_rfc: completion of port %0d did not follow its last beat", p);
    assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      done_valid[p] |-> $past(w_accept[p] && w_last[p]))
    else $error("aby_rfc: completion of port %0d without a last beat", p);
  end

  // An allocation's late data never lands on an entry that R2 still has to read
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_lane
    for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
      assert property (@(posedge clk) disable iff (!rst_n)
        r2_pin[i][k] |-> late_port[r2_inst[i].slot][k] == '0)
      else $error("aby_rfc: late data landed on entry %0d pinned by R2 lane %0d", k, i);
    end
  end

  // Entries R2 pins now, which the exclusion registered a cycle ahead must cover
  logic [RFC_SLOTS-1:0][ENTRIES-1:0] r2_pinned;

  always_comb begin
    r2_pinned = '0;
    for (int i = 0; i < ISSUE_W; i++) begin
      r2_pinned[r2_inst[i].slot] = r2_pinned[r2_inst[i].slot] | r2_pin[i];
    end
  end

  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_pinned
    assert property (@(posedge clk) disable iff (!rst_n) (r2_pinned[s] & ~pinned[s]) == '0)
    else $error("aby_rfc: slot %0d has an R2 pin the registered exclusion missed", s);
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Six entries leave a victim for four ports unless some are pinned
    assert property (@(posedge clk) disable iff (!rst_n)
      w_valid[p] && w_kind[p] == WB_ALLOC && pinned[w_slot[p]] == '0 |-> w_victim_found[p])
    else $error("aby_rfc: no victim for port %0d", p);

    // A victim is never pinned, and never an entry that another write of the
    // cycle hits
    assert property (@(posedge clk) disable iff (!rst_n)
      w_grant[p] && w_kind[p] == WB_ALLOC |-> (w_victim_entry[p] & r2_pinned[w_slot[p]]) == '0)
    else $error("aby_rfc: port %0d took a pinned entry as its victim", p);
    for (genvar q = 0; q < PORTS; q++) begin : g_other
      if (q != p) begin : g_pair
        assert property (@(posedge clk) disable iff (!rst_n)
          w_valid[p] && w_valid[q] && w_kind[p] == WB_ALLOC && w_kind[q] == WB_HIT &&
          w_slot[p] == w_slot[q] |-> (w_victim_entry[p] & w_hit_entry[q]) == '0)
        else $error("aby_rfc: port %0d took the entry that port %0d hits", p, q);
      end
    end

    // The scheduler flushes a slot only when its warp has no short-latency
    // result in flight. Global-load data may arrive during the flush.
    assert property (@(posedge clk) disable iff (!rst_n)
      !(w_write[p] && !(p == LSU_PORT && lsu_global_load) && flush_busy && owner_valid[flush_slot]
        && owner[flush_slot] == w_warp[p]))
    else $error("aby_rfc: result of warp %0d arrived during its flush", w_warp[p]);
  end

  // Global-load data enters only a slot its warp owns and that is not being
  // flushed, and any MRF write of it keeps the load cause
  assert property (@(posedge clk) disable iff (!rst_n)
    w_valid[LSU_PORT] && lsu_global_load && (w_kind[LSU_PORT] == WB_HIT || w_kind[LSU_PORT] == WB_ALLOC)
    |-> owner_valid[w_slot[LSU_PORT]] && owner[w_slot[LSU_PORT]] == w_warp[LSU_PORT]
      && !(flush_busy && flush_slot == w_slot[LSU_PORT]) && !bypass)
  else $error("aby_rfc: global-load data of warp %0d written to a slot it does not hold", w_warp[LSU_PORT]);

  // Rule 4 removes a load's destination entry at issue and the scoreboard
  // holds every other writer off, so only a later beat of the same result
  // can hit
  assert property (@(posedge clk) disable iff (!rst_n)
    w_valid[LSU_PORT] && lsu_global_load && w_kind[LSU_PORT] == WB_HIT |-> lsu_beat != '0)
  else $error("aby_rfc: global-load data of warp %0d hit an entry at its first beat", w_warp[LSU_PORT]);

  // A write-back flush never walks a slot with an entry still waiting for a
  // later beat, and a slot leaves a flush empty
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_busy && !flush_drop_now |-> pending[flush_slot] == '0)
  else $error("aby_rfc: slot %0d flushed between the beats of a result", flush_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
    flush_done |-> valid[flush_done_slot] == '0 && pending[flush_done_slot] == '0)
  else $error("aby_rfc: slot %0d left its flush with entries", flush_done_slot);

  for (genvar q = 0; q < RFC_WRITES; q++) begin : g_load_cause
    assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid[q] && !wr_from_entry[q] && wr_port[q] == 2'(LSU_PORT) && lsu_global_load
      |-> wr_cause[q] == MRFWR_LOAD)
    else $error("aby_rfc: global-load data sent to the MRF without the load cause");
  end

  // The bypass register lags the control bit by a cycle, which is safe only
  // while the RFC holds no slot and no instruction
  assert property (@(posedge clk) disable iff (!rst_n)
    bypass_next != bypass |-> owner_valid == '0 && issue_valid == '0 && r1_valid == '0 &&
      r2_valid == '0 && w_valid == '0)
  else $error("aby_rfc: bypass changed with work in the RFC");

  // Loads of each warp past R and not yet complete
  logic [WARPS-1:0][7:0] loads;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        logic up;
        logic down;
        up = 1'b0;
        for (int i = 0; i < ISSUE_W; i++) begin
          if (r2_fire[i] && r2_load[i] && r2_inst[i].warp == warp_t'(w)) begin
            up = 1'b1;
          end
        end
        down = lsu_done && lsu_done_warp == warp_t'(w) && loads[w] != '0;
        loads[w] <= loads[w] + 8'(up) - 8'(down);
      end
    end
  end

  // Cover points
  logic demote_dirty_load;
  logic load_hits_dirty;
  logic load_full;
  logic merge;
  logic dead_free;
  logic partly_dead_writeback;
  logic hit_with_alloc;
  logic victim_lands;

  always_comb begin
    victim_lands = 1'b0;
    for (int q = 0; q < RFC_WRITES; q++) begin
      if (push_valid[q] && push_from_entry[q] && late_port[push_slot[q]][push_entry[q]] != '0) begin
        victim_lands = 1'b1;
      end
    end
    demote_dirty_load = flush_start && !flush_start_drop && owner_valid[flush_start_slot]
                      && dirty[flush_start_slot] != '0 && loads[owner[flush_start_slot]] != '0;
    load_hits_dirty = 1'b0;
    load_full = 1'b0;
    merge = 1'b0;
    dead_free = 1'b0;
    for (int i = 0; i < ISSUE_W; i++) begin
      if (r2_wb_grant[i] && r2_load_spill[i]) begin
        load_hits_dirty = 1'b1;
      end
      if (r2_act[i] && r2_load[i] && (r2_load_entry[i] & dirty[r2_inst[i].slot]) != '0) begin
        load_hits_dirty = 1'b1;
        load_full = 1'b1;
      end
      if (r2_wb_grant[i] && !r2_load_spill[i] && r2_merge_entry[i] != '0) begin
        merge = 1'b1;
      end
      if (r2_dead_free[i] != '0) begin
        dead_free = 1'b1;
      end
    end
    partly_dead_writeback = flush_grant && dead[flush_slot][flush_entry] != '0;
    hit_with_alloc = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (w_grant[p] && w_kind[p] == WB_ALLOC && w_victim_valid[p]
          && dirty[w_slot[p]][w_victim[p]] && dead[w_slot[p]][w_victim[p]] != '0
          && !(&dead[w_slot[p]][w_victim[p]])) begin
        partly_dead_writeback = 1'b1;
      end
      for (int q = 0; q < PORTS; q++) begin
        if (p != q && w_grant[p] && w_grant[q] && w_kind[p] == WB_HIT && w_kind[q] == WB_ALLOC
            && w_slot[p] == w_slot[q]) begin
          hit_with_alloc = 1'b1;
        end
      end
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  covergroup rfc_cover @(posedge clk);
    option.per_instance = 0;
    demote_dirty_load: coverpoint demote_dirty_load iff (rst_n) {bins hit = {1'b1};}
    load_dirty_mask: coverpoint load_full iff (rst_n && load_hits_dirty) {
      bins partial = {1'b0};
      bins full = {1'b1};
    }
    merge: coverpoint merge iff (rst_n) {bins hit = {1'b1};}
    dead_free: coverpoint dead_free iff (rst_n) {bins hit = {1'b1};}
    dead_one_side: coverpoint partly_dead_writeback iff (rst_n) {bins hit = {1'b1};}
    hit_with_alloc: coverpoint hit_with_alloc iff (rst_n) {bins hit = {1'b1};}
    victim_lands: coverpoint victim_lands iff (rst_n) {bins hit = {1'b1};}
    bypass_write: coverpoint bypass iff (rst_n && w_valid != '0) {bins hit = {1'b1};}
  endgroup

  rfc_cover cover_rfc = new();
  // verilator lint_on UNUSEDSIGNAL

endmodule

bind aby_rfc aby_rfc_checker u_checker (
    .clk             (clk),
    .rst_n           (rst_n),
    .owner_valid     (owner_valid),
    .owner           (owner),
    .flush_busy      (flush_busy),
    .flush_slot      (flush_slot),
    .w_valid         (w_valid),
    .w_write         (w_write),
    .w_warp          (w_warp),
    .w_kind          (w_kind),
    .w_victim_found  (w_victim_found),
    .wr_valid        (wr_valid),
    .issue_valid     (issue.valid),
    .dirty           (dirty),
    .dead            (dead),
    .flush_start     (slot.flush_valid && slot.flush_ready),
    .flush_start_slot(slot.flush_slot),
    .flush_start_drop(slot.flush_drop),
    .flush_grant     (flush_grant),
    .flush_entry     (flush_entry),
    .r2_fire         (r2_fire),
    .r2_act          (r2_act),
    .r2_load         (r2_load),
    .r2_load_spill   (r2_load_spill),
    .r2_load_entry   (r2_load_entry),
    .r2_merge_entry  (r2_merge_entry),
    .r2_wb_grant     (r2_wb_grant),
    .r2_dead_free    (r2_dead_free),
    .r2_pin          (r2_pin),
    .pinned          (pinned),
    .r2_inst         (r2_inst),
    .r2_valid        (r2_valid),
    .r1_valid        (r1_valid),
    .w_hit_entry     (w_hit_entry),
    .w_victim_entry  (w_victim_entry),
    .w_grant         (w_grant),
    .w_slot          (w_slot),
    .w_victim        (w_victim),
    .w_victim_valid  (w_victim_valid),
    .lsu_global_load (w_global_load[LSU_PORT]),
    .lsu_beat        (w_beat[LSU_PORT]),
    .valid           (valid),
    .pending         (pending),
    .flush_done      (slot.flush_done),
    .flush_drop_now  (flush_drop),
    .flush_done_slot (slot.flush_done_slot),
    .wr_port         (wr_port),
    .wr_cause        (wr_cause),
    .lsu_done        (done.valid[3] && done.rd_en[3]),
    .lsu_done_warp   (done.warp[3]),
    .bypass          (bypass),
    .bypass_next     (ctx.rfc_bypass),
    .wr_from_entry   (wr_from_entry),
    .wr_slot         (wr_slot),
    .wr_entry        (wr_entry),
    .entry_written   (entry_written),
    .entry_alloc     (entry_alloc),
    .late_port       (late_port),
    .w_accept        (w_accept),
    .w_last          (w_last),
    .w_rd            (w_rd),
    .done_valid      (done.valid),
    .done_warp       (done.warp),
    .done_rd         (done.rd),
    .push_valid      (push_valid),
    .push_from_entry (push_from_entry),
    .push_slot       (push_slot),
    .push_entry      (push_entry),
    .flush_index     (flush_index)
);
