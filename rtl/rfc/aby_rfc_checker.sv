// Invariants of the register file cache, bound into aby_rfc
module aby_rfc_checker
  import aby_pkg::*;
#(
  parameter int unsigned ENTRIES = RFC_ENTRIES,
  parameter int unsigned ENTRY_W = $clog2(RFC_ENTRIES),
  parameter int unsigned PORTS   = 4
) (
  input logic                                   clk,
  input logic                                   rst_n,
  input logic      [RFC_SLOTS-1:0][ENTRIES-1:0] valid,
  input reg_t      [RFC_SLOTS-1:0][ENTRIES-1:0] tag,
  input logic      [RFC_SLOTS-1:0]              owner_valid,
  input warp_t     [RFC_SLOTS-1:0]              owner,
  input logic                                   flush_busy,
  input rfc_slot_t                              flush_slot,
  input logic      [    PORTS-1:0]              w_valid,
  input logic      [    PORTS-1:0]              w_write,
  input warp_t     [    PORTS-1:0]              w_warp,
  input logic      [    PORTS-1:0][        1:0] w_kind,
  input logic      [    PORTS-1:0]              w_victim_found,
  input logic      [          1:0]              write_capacity,
  input logic      [          1:0]              wr_valid,
  input logic      [  ISSUE_W-1:0]              issue_valid,
  input logic      [  ISSUE_W-1:0]              issue_ready,
  input issue_t    [  ISSUE_W-1:0]              issue_inst,
  input logic      [RFC_SLOTS-1:0][ENTRIES-1:0] dirty,
  input mask_t     [RFC_SLOTS-1:0][ENTRIES-1:0] dead,
  input mask_t     [RFC_SLOTS-1:0][ENTRIES-1:0] filled,
  input logic      [RFC_SLOTS-1:0][ENTRIES-1:0] pending,
  input logic                                   flush_start,
  input rfc_slot_t                              flush_start_slot,
  input logic                                   flush_start_drop,
  input logic                                   flush_grant,
  input logic      [ENTRY_W-1:0]                flush_entry,
  input logic      [  ISSUE_W-1:0]              r_fire,
  input logic      [  ISSUE_W-1:0]              r_load,
  input logic      [  ISSUE_W-1:0]              r_load_spill,
  input logic      [  ISSUE_W-1:0][ENTRIES-1:0] r_load_entry,
  input logic      [  ISSUE_W-1:0][ENTRIES-1:0] r_merge_entry,
  input logic      [  ISSUE_W-1:0]              r_wb_grant,
  input logic      [  ISSUE_W-1:0]              r_behind,
  input logic      [  ISSUE_W-1:0][ENTRIES-1:0] r_dead_free,
  input logic      [  ISSUE_W-1:0][2:0][ENTRIES-1:0] r_hit_entry,
  input issue_t    [  ISSUE_W-1:0]              r_inst,
  input logic      [    PORTS-1:0]              w_grant,
  input rfc_slot_t [    PORTS-1:0]              w_slot,
  input logic      [    PORTS-1:0][ENTRY_W-1:0] w_victim,
  input logic      [    PORTS-1:0]              w_victim_valid,
  input logic                                   lsu_done,
  input warp_t                                  lsu_done_warp,
  input logic                                   bypass,
  input logic                                   bypass_next,
  input logic      [  ISSUE_W-1:0]              r_valid,
  input logic      [RFC_SLOTS-1:0][ENTRIES-1:0][PORTS-1:0] entry_port
);

  localparam logic [1:0] KIND_HIT = 2'd1;
  localparam logic [1:0] KIND_ALLOC = 2'd2;

  // A register has at most one entry in its slot
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_slot
    for (genvar a = 0; a < ENTRIES; a++) begin : g_a
      for (genvar b = a + 1; b < ENTRIES; b++) begin : g_b
        assert property (@(posedge clk) disable iff (!rst_n)
          !(valid[s][a] && valid[s][b] && tag[s][a] == tag[s][b]))
        else $error("aby_rfc: slot %0d holds one register twice", s);
      end
    end
    for (genvar t = s + 1; t < RFC_SLOTS; t++) begin : g_owner
      assert property (@(posedge clk) disable iff (!rst_n)
        !(owner_valid[s] && owner_valid[t] && owner[s] == owner[t]))
      else $error("aby_rfc: warp %0d owns two slots", owner[s]);
    end
  end

  // An entry holds live threads unless later beats of its write are still to come
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_live
    for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
      assert property (@(posedge clk) disable iff (!rst_n)
        valid[s][k] && !pending[s][k] |-> (filled[s][k] & ~dead[s][k]) != '0)
      else $error("aby_rfc: slot %0d entry %0d valid with no live thread", s, k);
    end
  end

  // A source hit holds every active thread of its instruction
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_hit
    for (genvar j = 0; j < 3; j++) begin : g_source
      for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
        assert property (@(posedge clk) disable iff (!rst_n)
          r_fire[i] && r_hit_entry[i][j][k] |-> (r_inst[i].mask & ~filled[r_inst[i].slot][k]) == '0)
        else $error("aby_rfc: lane %0d source %0d hit an entry missing active threads", i, j);
      end
    end
  end

  // A lane behind an older instruction of its warp neither fires nor writes back
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_behind
    assert property (@(posedge clk) disable iff (!rst_n)
      r_behind[i] |-> !r_fire[i] && !r_wb_grant[i])
    else $error("aby_rfc: lane %0d acted ahead of an older instruction of its warp", i);
  end

  // Write-queue ports are raised only with room, in port order
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_valid[0] -> write_capacity >= 2'd1) && (wr_valid[1] -> write_capacity >= 2'd2 && wr_valid[0]))
  else $error("aby_rfc: write-queue port raised without room");

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    // Six entries always leave a victim for four ports and one load at R
    assert property (@(posedge clk) disable iff (!rst_n)
      w_valid[p] && w_kind[p] == KIND_ALLOC |-> w_victim_found[p])
    else $error("aby_rfc: no victim for port %0d", p);

    // The scheduler flushes a slot only when its warp has no result in flight
    assert property (@(posedge clk) disable iff (!rst_n)
      !(w_write[p] && flush_busy && owner_valid[flush_slot] && owner[flush_slot] == w_warp[p]))
    else $error("aby_rfc: result of warp %0d arrived during its flush", w_warp[p]);
  end

  // The slot data ORs the ports of an entry, so only one may write it a cycle
  for (genvar s = 0; s < RFC_SLOTS; s++) begin : g_write
    for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(entry_port[s][k]))
      else $error("aby_rfc: two ports wrote slot %0d entry %0d", s, k);
    end
  end

  // The bypass register lags the control bit by a cycle, which is safe only
  // while the RFC holds no slot and no instruction
  assert property (@(posedge clk) disable iff (!rst_n)
    bypass_next != bypass |-> owner_valid == '0 && issue_valid == '0 && r_valid == '0 && w_valid == '0)
  else $error("aby_rfc: bypass changed with work in the RFC");

  // Issue handshake
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_issue
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[i] && !issue_ready[i] |=> issue_valid[i] && $stable(
      issue_inst[i]
    ))
    else $error("aby_rfc: issue lane %0d changed while stalled", i);
  end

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
          if (r_fire[i] && r_inst[i].uop.unit == UNIT_LSU && r_inst[i].uop.rd_en
              && r_inst[i].warp == warp_t'(w)) begin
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

  always_comb begin
    demote_dirty_load = flush_start && !flush_start_drop && owner_valid[flush_start_slot]
                      && dirty[flush_start_slot] != '0 && loads[owner[flush_start_slot]] != '0;
    load_hits_dirty = 1'b0;
    load_full = 1'b0;
    merge = 1'b0;
    dead_free = 1'b0;
    for (int i = 0; i < ISSUE_W; i++) begin
      if (r_wb_grant[i] && r_load_spill[i]) begin
        load_hits_dirty = 1'b1;
      end
      if (r_fire[i] && r_load[i] && (r_load_entry[i] & dirty[r_inst[i].slot]) != '0) begin
        load_hits_dirty = 1'b1;
        load_full = 1'b1;
      end
      if (r_wb_grant[i] && !r_load_spill[i] && r_merge_entry[i] != '0) begin
        merge = 1'b1;
      end
      if (r_fire[i] && r_dead_free[i] != '0) begin
        dead_free = 1'b1;
      end
    end
    partly_dead_writeback = flush_grant && dead[flush_slot][flush_entry] != '0;
    hit_with_alloc = 1'b0;
    for (int p = 0; p < PORTS; p++) begin
      if (w_grant[p] && w_kind[p] == KIND_ALLOC && w_victim_valid[p]
          && dirty[w_slot[p]][w_victim[p]] && dead[w_slot[p]][w_victim[p]] != '0
          && !(&dead[w_slot[p]][w_victim[p]])) begin
        partly_dead_writeback = 1'b1;
      end
      for (int q = 0; q < PORTS; q++) begin
        if (p != q && w_grant[p] && w_grant[q] && w_kind[p] == KIND_HIT && w_kind[q] == KIND_ALLOC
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
    bypass_write: coverpoint bypass iff (rst_n && w_valid != '0) {bins hit = {1'b1};}
  endgroup

  rfc_cover cover_rfc = new();
  // verilator lint_on UNUSEDSIGNAL

endmodule

bind aby_rfc aby_rfc_checker u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .valid         (valid),
  .tag           (tag),
  .owner_valid   (owner_valid),
  .owner         (owner),
  .flush_busy    (flush_busy),
  .flush_slot    (flush_slot),
  .w_valid       (w_valid),
  .w_write       (w_write),
  .w_warp        (w_warp),
  .w_kind        (w_kind),
  .w_victim_found(w_victim_found),
  .write_capacity(write_capacity),
  .wr_valid      (wr_valid),
  .issue_valid   (issue.valid),
  .issue_ready   (issue.ready),
  .issue_inst    (issue.inst),
  .dirty         (dirty),
  .dead          (dead),
  .filled        (filled),
  .pending       (pending),
  .flush_start   (slot.flush_valid && slot.flush_ready),
  .flush_start_slot(slot.flush_slot),
  .flush_start_drop(slot.flush_drop),
  .flush_grant   (flush_grant),
  .flush_entry   (flush_entry),
  .r_fire        (r_fire),
  .r_load        (r_load),
  .r_load_spill  (r_load_spill),
  .r_load_entry  (r_load_entry),
  .r_merge_entry (r_merge_entry),
  .r_wb_grant    (r_wb_grant),
  .r_behind      (r_behind),
  .r_dead_free   (r_dead_free),
  .r_hit_entry   (r_hit_entry),
  .r_inst        (r_inst),
  .w_grant       (w_grant),
  .w_slot        (w_slot),
  .w_victim      (w_victim),
  .w_victim_valid(w_victim_valid),
  .lsu_done      (done.valid[3] && done.rd_en[3]),
  .lsu_done_warp (done.warp[3]),
  .bypass        (bypass),
  .bypass_next   (ctx.rfc_bypass),
  .r_valid       (r_valid),
  .entry_port    (entry_port)
);
