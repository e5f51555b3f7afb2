// Invariants of the collectors and dispatch registers, bound into aby_mrf_collect
module aby_mrf_collect_checker
  import aby_pkg::*;
  import aby_mrf_pkg::*;
#(
  parameter int unsigned HOLDERS = MRF_HOLDERS,
  parameter int unsigned SOURCES = MRF_SOURCES
) (
  input logic                                               clk,
  input logic                                               rst_n,
  input logic        [6:0]                                  rows_per_warp,
  input logic        [ISSUE_W-1:0]                          offer_valid,
  input logic        [ISSUE_W-1:0]                          offer_ready,
  input issue_t      [ISSUE_W-1:0]                          offer_inst,
  input logic        [HOLDERS-1:0]                          hold_valid,
  input issue_t      [HOLDERS-1:0]                          hold_inst,
  input warp_t       [HOLDERS-1:0]                          hold_warp,
  input reg_t        [HOLDERS-1:0][SOURCES-1:0]             hold_src,
  input beat_t       [HOLDERS-1:0]                          hold_beat,
  input logic        [HOLDERS-1:0][SOURCES-1:0][BEATS-1:0]  hold_pend,
  input mrf_row_t    [HOLDERS-1:0][SOURCES-1:0]             hold_row,
  input mrf_bank_t   [HOLDERS-1:0][SOURCES-1:0]             hold_bank,
  input logic        [HOLDERS-1:0][HOLDERS-1:0]             older,
  input logic        [COLLECTORS-1:0]                       hold_release,
  input logic                                               any_blocked,
  input logic        [ISSUE_W-1:0]                          accept,
  input logic        [ISSUE_W-1:0]                          accept_collector,
  input mrf_holder_t [ISSUE_W-1:0]                          accept_holder,
  input logic        [ISSUE_W-1:0][SOURCES-1:0][BEATS-1:0]  accept_pend,
  input logic        [ISSUE_W-1:0]                          need,
  input logic        [ISSUE_W-1:0]                          known_q,
  input logic        [ISSUE_W-1:0]                          need_q
);

  // Holder age order: every pair of held instructions one way only, so one
  // read wins each bank
  for (genvar h = 0; h < HOLDERS; h++) begin : g_age
    for (genvar k = h + 1; k < HOLDERS; k++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid[h] && hold_valid[k] |-> older[h][k] != older[k][h])
      else $error("aby_mrf: holders %0d and %0d have no age order", h, k);
    end
  end

  // Reads belong to collectors, all of them before the first beat leaves
  for (genvar h = 0; h < HOLDERS; h++) begin : g_pend
    if (h >= COLLECTORS) begin : g_direct
      assert property (@(posedge clk) disable iff (!rst_n) hold_pend[h] == '0)
      else $error("aby_mrf: dispatch register %0d has reads pending", h);
      assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid[h] |-> hold_inst[h].uop.unit != UNIT_LSU)
      else $error("aby_mrf: dispatch register %0d holds a memory instruction", h);
    end
    assert property (@(posedge clk) disable iff (!rst_n)
      hold_pend[h] != '0 |-> hold_valid[h] && hold_beat[h] == '0)
    else $error("aby_mrf: holder %0d has reads pending after a dispatch", h);

    // Rows and banks of a held instruction's sources
    for (genvar j = 0; j < SOURCES; j++) begin : g_source
      assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid[h] |-> hold_bank[h][j] == MRF_BANK_W'(hold_warp[h] + hold_src[h][j])
                          && hold_row[h][j] == MRF_ROW_W'(MRF_ROW_W'(hold_warp[h]) *
                          MRF_ROW_W'(rows_per_warp) + MRF_ROW_W'(hold_src[h][j] >>
                          MRF_BANK_W) * MRF_ROW_W'(BEATS)))
      else $error("aby_mrf: holder %0d source %0d row or bank disagrees with its register", h, j);
    end
  end

  for (genvar i = 0; i < ISSUE_W; i++) begin : g_accept
    // A holder is taken only when it was free at the start of the cycle, a
    // collector never in its release cycle
    assert property (@(posedge clk) disable iff (!rst_n)
      accept[i] |-> !hold_valid[accept_holder[i]])
    else $error("aby_mrf: lane %0d took holder %0d while it was held", i, accept_holder[i]);

    // The holder kind matches the need, and a dispatch register is the lane's own
    assert property (@(posedge clk) disable iff (!rst_n)
      accept[i] |-> (int'(accept_holder[i]) < COLLECTORS) == accept_collector[i])
    else $error("aby_mrf: lane %0d took holder %0d of the wrong kind", i, accept_holder[i]);
    assert property (@(posedge clk) disable iff (!rst_n)
      accept[i] && !accept_collector[i] |->
      (int'(accept_holder[i]) - COLLECTORS) % ISSUE_W == i && accept_pend[i] == '0 && !need[i])
    else $error("aby_mrf: lane %0d sent an instruction that needs a collector to holder %0d", i,
                accept_holder[i]);

    // The registered need of a waiting offer never misses a need that the
    // offer has now
    assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid[i] && known_q[i] && !need_q[i] |-> !need[i])
    else $error("aby_mrf: lane %0d needs a collector that its registered need lacks", i);

    // A refused offer that is still offered is the same instruction, which
    // the registered need relies on
    assert property (@(posedge clk) disable iff (!rst_n)
      offer_valid[i] && !offer_ready[i] |=> !offer_valid[i] || $stable(offer_inst[i]))
    else $error("aby_mrf: lane %0d changed a refused offer", i);
  end

  for (genvar c = 0; c < COLLECTORS; c++) begin : g_reuse
    for (genvar i = 0; i < ISSUE_W; i++) begin : g_lane
      assert property (@(posedge clk) disable iff (!rst_n)
        hold_release[c] |-> !accept[i] || int'(accept_holder[i]) != c)
      else $error("aby_mrf: lane %0d took collector %0d in its release cycle", i, c);
    end
  end

  // Two lanes never take one holder
  if (ISSUE_W > 1) begin : g_two_lanes
    assert property (@(posedge clk) disable iff (!rst_n)
      accept[0] && accept[1] |-> accept_holder[0] != accept_holder[1])
    else $error("aby_mrf: both lanes took holder %0d", accept_holder[0]);
  end

  // Cover points
  logic same_bank_sources;
  logic direct_dispatch;
  logic need_waited;

  always_comb begin
    same_bank_sources = 1'b0;
    for (int h = 0; h < HOLDERS; h++) begin
      for (int a = 0; a < SOURCES; a++) begin
        for (int b = a + 1; b < SOURCES; b++) begin
          if (hold_valid[h] && (|hold_pend[h][a]) && (|hold_pend[h][b])
              && hold_bank[h][a] == hold_bank[h][b] && (&hold_inst[h].mask)) begin
            same_bank_sources = 1'b1;
          end
        end
      end
    end
    direct_dispatch = |(accept & ~accept_collector);
    need_waited = |(accept & known_q & ~need_q);
  end

  // verilator lint_off UNUSEDSIGNAL
  covergroup collect_cover @(posedge clk);
    option.per_instance = 0;
    one_register_bank: coverpoint same_bank_sources iff (rst_n) {bins hit = {1'b1};}
    read_waits_queue: coverpoint any_blocked iff (rst_n) {bins hit = {1'b1};}
    direct_dispatch: coverpoint direct_dispatch iff (rst_n) {bins hit = {1'b1};}
    direct_after_wait: coverpoint need_waited iff (rst_n) {bins hit = {1'b1};}
  endgroup

  collect_cover cover_collect = new();
  // verilator lint_on UNUSEDSIGNAL

endmodule

bind aby_mrf_collect aby_mrf_collect_checker u_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .rows_per_warp   (rows_per_warp),
  .offer_valid     (operand.valid),
  .offer_ready     (operand.ready),
  .offer_inst      (operand.inst),
  .hold_valid      (hold_valid),
  .hold_inst       (hold_inst),
  .hold_warp       (hold_warp),
  .hold_src        (hold_src),
  .hold_beat       (hold_beat),
  .hold_pend       (hold_pend),
  .hold_row        (hold_row),
  .hold_bank       (hold_bank),
  .older           (older),
  .hold_release    (hold_release[COLLECTORS-1:0]),
  .any_blocked     (any_blocked),
  .accept          (accept),
  .accept_collector(accept_collector),
  .accept_holder   (accept_holder),
  .accept_pend     (accept_pend),
  .need            (need),
  .known_q         (known_q),
  .need_q          (need_q)
);
