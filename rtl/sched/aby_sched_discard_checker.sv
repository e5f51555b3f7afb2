// Results issued behind a memory instruction, bound into aby_sm. We order a
// result against its warp's unchecked and faulted memory instructions by a
// full issue count per warp, since a warp can issue any number of
// instructions past a load or atomic that waits for the L2. A result's count
// is the one recorded at issue for the writer of its register, because the
// scoreboard lets only one instruction of a warp write a register at a time.
module aby_sched_discard_checker
  import aby_pkg::*;
#(
    parameter int unsigned UNITS = 4
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic   [ISSUE_W-1:0]  issue_fire,
    input issue_t [ISSUE_W-1:0]  issue_inst,
    input logic                  check_valid,
    input warp_t                 check_warp,
    input logic                  check_fault,
    input logic                  launch_valid,
    input warp_t                 launch_warp,
    input logic   [  UNITS-1:0]  wb_valid,
    input logic   [  UNITS-1:0]  wb_wr_en,
    input warp_t  [  UNITS-1:0]  wb_warp,
    input seq_t   [  UNITS-1:0]  wb_seq,
    input reg_t   [  UNITS-1:0]  wb_rd,
    input logic   [  WARPS-1:0]  discard,
    input logic   [  WARPS-1:0]  warp_killed
);

  // Issue count, wide enough never to wrap in simulation
  typedef logic [63:0] order_t;

  order_t [WARPS-1:0] issued;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        for (int s = 0; s < ISSUE_W; s++) begin
          if (issue_fire[s] && issue_inst[s].warp == warp_t'(w)) begin
            issued[w] <= issued[w] + 1'b1;
          end
        end
      end
    end
  end

  // Writer of each warp register
  order_t writer_order[WARPS][REGS];
  seq_t writer_seq[WARPS][REGS];
  logic [WARPS-1:0][REGS-1:0] writer_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_known <= '0;
    end else begin
      for (int s = 0; s < ISSUE_W; s++) begin
        if (issue_fire[s] && issue_inst[s].uop.rd_en) begin
          writer_known[issue_inst[s].warp][issue_inst[s].uop.rd] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ISSUE_W; s++) begin
      if (issue_fire[s] && issue_inst[s].uop.rd_en) begin
        writer_order[issue_inst[s].warp][issue_inst[s].uop.rd] <= issued[issue_inst[s].warp];
        writer_seq[issue_inst[s].warp][issue_inst[s].uop.rd] <= issue_inst[s].seq;
      end
    end
  end

  // Each warp's unchecked memory instruction and its faulted one
  logic   [WARPS-1:0] pending;
  order_t [WARPS-1:0] pending_order;
  seq_t   [WARPS-1:0] pending_seq;
  logic   [WARPS-1:0] faulted;
  order_t [WARPS-1:0] faulted_order;
  seq_t   [WARPS-1:0] faulted_seq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= '0;
      faulted <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        if (launch_valid && launch_warp == warp_t'(w)) begin
          pending[w] <= 1'b0;
          faulted[w] <= 1'b0;
        end else if (check_valid && check_warp == warp_t'(w)) begin
          pending[w] <= 1'b0;
          if (check_fault && !faulted[w]) begin
            faulted[w] <= 1'b1;
            faulted_order[w] <= pending_order[w];
            faulted_seq[w] <= pending_seq[w];
          end
        end
        for (int s = 0; s < ISSUE_W; s++) begin
          if (issue_fire[s] && issue_inst[s].warp == warp_t'(w)
              && issue_inst[s].uop.unit == UNIT_LSU) begin
            pending[w] <= 1'b1;
            pending_order[w] <= issued[w];
            pending_seq[w] <= issue_inst[s].seq;
          end
        end
      end
    end
  end

  // The RFC drops a result only from the cycle after the faulting check, so
  // no younger result may reach W up to that check. After it every younger
  // result must meet the discard or the kill. Younger means a larger issue
  // count than the memory instruction's.
  logic   [UNITS-1:0] writing;
  order_t [UNITS-1:0] result_order;
  logic   [UNITS-1:0] writer_match;
  logic   [UNITS-1:0] behind_pending;
  logic   [UNITS-1:0] behind_fault;
  logic   [UNITS-1:0] dropped;

  always_comb begin
    for (int p = 0; p < UNITS; p++) begin
      writing[p] = wb_valid[p] && wb_wr_en[p];
      result_order[p] = writer_order[wb_warp[p]][wb_rd[p]];
      writer_match[p] = writer_known[wb_warp[p]][wb_rd[p]]
                      && writer_seq[wb_warp[p]][wb_rd[p]] == wb_seq[p];
      behind_pending[p] = writing[p] && pending[wb_warp[p]]
                        && result_order[p] > pending_order[wb_warp[p]];
      behind_fault[p] = writing[p] && faulted[wb_warp[p]]
                      && result_order[p] > faulted_order[wb_warp[p]];
      dropped[p] = discard[wb_warp[p]] || warp_killed[wb_warp[p]];
    end
  end

  for (genvar p = 0; p < UNITS; p++) begin : g_port
    // A result with no writer of its register in flight is a scoreboard
    // fault, and it would leave the two orders below meaningless
    assert property (@(posedge clk) disable iff (!rst_n) writing[p] |-> writer_match[p])
    else $error("sched: warp %0d seq %0d wrote register %0d with no writer of that seq in flight",
                wb_warp[p], wb_seq[p], wb_rd[p]);

    assert property (@(posedge clk) disable iff (!rst_n) !behind_pending[p])
    else $error("sched: warp %0d seq %0d reached write-back before the check of seq %0d",
                wb_warp[p], wb_seq[p], pending_seq[wb_warp[p]]);

    assert property (@(posedge clk) disable iff (!rst_n) behind_fault[p] |-> dropped[p])
    else $error("sched: warp %0d seq %0d behind the faulted seq %0d reached write-back undiscarded",
                wb_warp[p], wb_seq[p], faulted_seq[wb_warp[p]]);
  end

endmodule

`ifndef SYNTHESIS
bind aby_sm aby_sched_discard_checker u_discard_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .issue_fire  (issue.valid & issue.ready),
    .issue_inst  (issue.inst),
    .check_valid (lsu_sched.check_valid),
    .check_warp  (lsu_sched.check_warp),
    .check_fault (lsu_sched.check_fault),
    .launch_valid(launch.valid),
    .launch_warp (launch.warp),
    .wb_valid    ({wb_lsu.valid, wb_div.valid, wb_fpu.valid, wb_alu.valid}),
    .wb_wr_en    ({wb_lsu.wr_en, wb_div.wr_en, wb_fpu.wr_en, wb_alu.wr_en}),
    .wb_warp     ({wb_lsu.warp, wb_div.warp, wb_fpu.warp, wb_alu.warp}),
    .wb_seq      ({wb_lsu.seq, wb_div.seq, wb_fpu.seq, wb_alu.seq}),
    .wb_rd       ({wb_lsu.rd, wb_div.rd, wb_fpu.rd, wb_alu.rd}),
    .discard     (slot.discard),
    .warp_killed (ctx.warp_killed)
);
`endif
