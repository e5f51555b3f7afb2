// Invariants of the RFC read stages, bound into aby_rfc_rstage
module aby_rfc_rstage_checker
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic            [  ISSUE_W-1:0]                       issue_valid,
    input logic            [  ISSUE_W-1:0]                       issue_ready,
    input issue_t          [  ISSUE_W-1:0]                       issue_inst,
    input logic            [  ISSUE_W-1:0]                       operand_valid,
    input logic            [  ISSUE_W-1:0]                       operand_ready,
    input logic            [  ISSUE_W-1:0][RFC_SOURCES-1:0]      operand_hit,
    input issue_t          [  ISSUE_W-1:0]                       operand_inst,
    input rfc_entry_mask_t [RFC_SLOTS-1:0]                       valid,
    input reg_t            [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      tag,
    input mask_t           [RFC_SLOTS-1:0][RFC_ENTRIES-1:0]      filled,
    input logic            [  ISSUE_W-1:0]                       r2_valid,
    input issue_t          [  ISSUE_W-1:0]                       r2_inst,
    input logic            [  ISSUE_W-1:0]                       r2_act,
    input logic            [  ISSUE_W-1:0]                       r2_acted,
    input logic            [  ISSUE_W-1:0]                       r2_flush_wait,
    input logic            [  ISSUE_W-1:0]                       r2_load_spill,
    input rfc_entry_mask_t [  ISSUE_W-1:0]                       r2_merge_entry,
    input logic            [  ISSUE_W-1:0]                       r2_wb_grant,
    input rfc_entry_mask_t [  ISSUE_W-1:0][RFC_SOURCES-1:0]      r2_hit_entry,
    input rfc_entry_mask_t [  ISSUE_W-1:0]                       r2_pin,
    input logic            [RFC_SLOTS-1:0]                       owner_valid,
    input warp_t           [RFC_SLOTS-1:0]                       owner,
    input logic                                                  flush_busy,
    input rfc_slot_t                                             flush_slot,
    input logic                                                  flush_drop,
    input rfc_entry_mask_t [  ISSUE_W-1:0]                       r2_load_entry,
    input rfc_entry_mask_t [  ISSUE_W-1:0][RFC_SOURCES-1:0]      r2_dead_entry
);

  // When R2 reads, each registered hit is still its source's entry and holds
  // every active thread
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_hit
    for (genvar j = 0; j < RFC_SOURCES; j++) begin : g_source
      for (genvar k = 0; k < RFC_ENTRIES; k++) begin : g_entry
        reg_t source;
        assign source = (j == 0) ? r2_inst[i].uop.rs1 : (j == 1) ? r2_inst[i].uop.rs2 : r2_inst[i].uop.rs3;
        assert property (@(posedge clk) disable iff (!rst_n)
          r2_act[i] && r2_hit_entry[i][j][k] |->
            valid[r2_inst[i].slot][k] && tag[r2_inst[i].slot][k] == source &&
            (r2_inst[i].mask & ~filled[r2_inst[i].slot][k]) == '0)
        else $error("aby_rfc: lane %0d source %0d read an entry that no longer holds it", i, j);
      end
    end
  end

  // R2 acts only on a slot that its own warp owns
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_owner
    assert property (@(posedge clk) disable iff (!rst_n)
      (r2_act[i] || r2_wb_grant[i]) && r2_pin[i] != '0 |->
        owner_valid[r2_inst[i].slot] && owner[r2_inst[i].slot] == r2_inst[i].warp)
    else $error("aby_rfc: lane %0d acted on a slot its warp does not own", i);
  end

  // One warp has at most one instruction in R2
  if (ISSUE_W > 1) begin : g_one_warp
    assert property (@(posedge clk) disable iff (!rst_n)
      !(r2_valid[0] && r2_valid[ISSUE_W-1] && r2_inst[0].warp == r2_inst[ISSUE_W-1].warp))
    else $error("aby_rfc: two instructions of warp %0d in R2", r2_inst[0].warp);
  end

  for (genvar i = 0; i < ISSUE_W; i++) begin : g_lane
    // R2 acts only on an instruction it holds
    assert property (@(posedge clk) disable iff (!rst_n) r2_act[i] |-> r2_valid[i])
    else $error("aby_rfc: lane %0d acted without an instruction", i);

    // The registered entries are used only up to R2's first offered cycle
    assert property (@(posedge clk) disable iff (!rst_n)
      r2_acted[i] |-> !r2_act[i] && !r2_wb_grant[i] && r2_pin[i] == '0)
    else $error("aby_rfc: lane %0d acted on its entries after its first offered cycle", i);

    // The registered offer is exactly R2 with its pushes made and no flush
    assert property (@(posedge clk) disable iff (!rst_n)
      operand_valid[i] == (r2_valid[i] && !r2_flush_wait[i] && !r2_load_spill[i] &&
                           r2_merge_entry[i] == '0))
    else $error("aby_rfc: registered offer of lane %0d disagrees with R2", i);

    // Issue and operand handshakes
    assert property (@(posedge clk) disable iff (!rst_n)
      issue_valid[i] && !issue_ready[i] |=> issue_valid[i] && $stable(issue_inst[i]))
    else $error("aby_rfc: issue lane %0d changed while stalled", i);
    assert property (@(posedge clk) disable iff (!rst_n)
      operand_valid[i] && !operand_ready[i] |=>
        !operand_valid[i] || ($stable(operand_inst[i]) && $stable(operand_hit[i])))
    else $error("aby_rfc: operand lane %0d changed while stalled", i);
  end

  // Sources that name one register hit or miss together, which the MRF's
  // queue search relies on
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_same
    reg_t [RFC_SOURCES-1:0] source;
    logic [RFC_SOURCES-1:0] source_en;

    assign source = {operand_inst[i].uop.rs3, operand_inst[i].uop.rs2, operand_inst[i].uop.rs1};
    assign source_en = {operand_inst[i].uop.rs3_en, operand_inst[i].uop.rs2_en,
                        operand_inst[i].uop.rs1_en};

    for (genvar j = 1; j < RFC_SOURCES; j++) begin : g_source
      for (genvar m = 0; m < j; m++) begin : g_other
        assert property (@(posedge clk) disable iff (!rst_n)
          operand_valid[i] && source_en[j] && source_en[m] && source[j] == source[m]
          |-> operand_hit[i][j] == operand_hit[i][m])
        else $error("aby_rfc: lane %0d hit one register on one source and missed on another", i);
      end
    end
  end

  // While R2 waits for its first offered cycle, the entries it names stay in
  // its warp's slot with the registers they were matched for, unless a drop
  // flush is clearing them. Pushes are done before R2 acts.
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_wait
    logic waits;
    logic kept;
    rfc_slot_t s;
    reg_t [RFC_SOURCES-1:0] source;
    logic [RFC_SOURCES-1:0] source_en;

    assign s = r2_inst[i].slot;
    assign waits = r2_valid[i] && !r2_acted[i];
    assign kept = !(flush_busy && flush_drop && flush_slot == s);
    assign source = {r2_inst[i].uop.rs3, r2_inst[i].uop.rs2, r2_inst[i].uop.rs1};
    assign source_en = {r2_inst[i].uop.rs3_en, r2_inst[i].uop.rs2_en, r2_inst[i].uop.rs1_en};

    assert property (@(posedge clk) disable iff (!rst_n)
      r2_valid[i] && r2_acted[i] |-> r2_merge_entry[i] == '0 && !r2_load_spill[i])
    else $error("aby_rfc: lane %0d acted with a push still to make", i);

    assert property (@(posedge clk) disable iff (!rst_n)
      waits && kept && r2_pin[i] != '0 |->
        r2_inst[i].has_slot && owner_valid[s] && owner[s] == r2_inst[i].warp &&
        !(flush_busy && flush_slot == s))
    else $error("aby_rfc: lane %0d holds entries of a slot its warp does not own", i);

    for (genvar k = 0; k < RFC_ENTRIES; k++) begin : g_entry
      assert property (@(posedge clk) disable iff (!rst_n)
        waits && kept && r2_load_entry[i][k] |->
          (!valid[s][k] || tag[s][k] == r2_inst[i].uop.rd) && (!r2_load_spill[i] || valid[s][k]))
      else $error("aby_rfc: lane %0d load entry %0d holds another register", i, k);

      for (genvar j = 0; j < RFC_SOURCES; j++) begin : g_source
        assert property (@(posedge clk) disable iff (!rst_n)
          waits && kept && r2_hit_entry[i][j][k] |->
            valid[s][k] && source_en[j] && tag[s][k] == source[j] &&
            (r2_inst[i].mask & ~filled[s][k]) == '0 && !r2_merge_entry[i][k] &&
            !(r2_load_spill[i] && r2_load_entry[i][k]))
        else $error("aby_rfc: lane %0d source %0d hit entry %0d changed while R2 waits", i, j, k);

        assert property (@(posedge clk) disable iff (!rst_n)
          waits && kept && r2_dead_entry[i][j][k] |->
            valid[s][k] && r2_inst[i].uop.dead && r2_inst[i].uop.dead_en[j] && tag[s][k] == source[j])
        else $error("aby_rfc: lane %0d DEAD entry %0d changed while R2 waits", i, k);
      end
    end
  end

  // A lane without a third read port never hits on its third source
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_third
    if (!RFC_THIRD_READ[i]) begin : g_cut
      assert property (@(posedge clk) disable iff (!rst_n) r2_hit_entry[i][2] == '0)
      else $error("aby_rfc: lane %0d hit on a third source it cannot read", i);
    end
  end

endmodule

bind aby_rfc_rstage aby_rfc_rstage_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .issue_valid  (issue.valid),
    .issue_ready  (issue.ready),
    .issue_inst   (issue.inst),
    .operand_valid(operand.valid),
    .operand_ready(operand.ready),
    .operand_hit  (operand.hit),
    .operand_inst (operand.inst),
    .valid        (valid),
    .tag          (tag),
    .filled       (filled),
    .r2_valid     (r2_valid),
    .r2_inst      (r2_inst),
    .r2_act       (r2_act),
    .r2_acted     (r2_acted),
    .r2_flush_wait(r2_flush_wait),
    .r2_load_spill(r2_load_spill),
    .r2_merge_entry(r2_merge_entry),
    .r2_wb_grant  (r2_wb_grant),
    .r2_hit_entry (r2_hit_entry),
    .r2_pin       (r2_pin),
    .owner_valid  (owner_valid),
    .owner        (owner),
    .flush_busy   (flush_busy),
    .flush_slot   (flush_slot),
    .flush_drop   (flush_drop),
    .r2_load_entry(r2_load_entry),
    .r2_dead_entry(r2_dead_entry)
);
