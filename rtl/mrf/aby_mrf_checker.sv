// Invariants of the main register file, bound into aby_mrf
module aby_mrf_checker
  import aby_pkg::*;
#(
  parameter int unsigned HOLDERS = COLLECTORS + ISSUE_W,
  parameter int unsigned SOURCES = 3,
  parameter int unsigned UNITS = 4,
  parameter int unsigned WQ_DEPTH = MRF_WQ_DEPTH
) (
  input logic                                                       clk,
  input logic                                                       rst_n,
  input logic  [       HOLDERS-1:0]                                 hold_valid,
  input warp_t [       HOLDERS-1:0]                                 hold_warp,
  input logic  [       HOLDERS-1:0][        SOURCES-1:0][BEATS-1:0] hold_pend,
  input logic  [       HOLDERS-1:0]                                 hold_release,
  input logic  [       HOLDERS-1:0][        HOLDERS-1:0]            older,
  input logic  [         UNITS-1:0]                                 unit_valid,
  input logic  [         UNITS-1:0]                                 unit_ready,
  input logic  [         UNITS-1:0][$clog2(HOLDERS)-1:0]            unit_holder,
  input logic  [     MRF_BANKS-1:0]                                 write_grant,
  input logic  [     MRF_BANKS-1:0]                                 bank_read,
  input logic  [     MRF_BANKS-1:0]                                 dbg_grant,
  input logic  [$clog2(WQ_DEPTH):0]                                 wq_count,
  input logic  [      WQ_DEPTH-1:0]                                 wq_entry_valid,
  input warp_t [      WQ_DEPTH-1:0]                                 wq_entry_warp,
  input reg_t  [      WQ_DEPTH-1:0]                                 wq_entry_rd,
  input reg_t  [       HOLDERS-1:0][        SOURCES-1:0]            hold_src,
  input logic  [       HOLDERS-1:0][        SOURCES-1:0]            read_grant,
  input logic  [     MRF_BANKS-1:0]                                 write_req,
  input logic  [     MRF_BANKS-1:0]                                 read_any,
  input logic                                                       write_first,
  input warp_t                                                      dbg_warp,
  input reg_t                                                       dbg_reg,
  input logic  [               6:0]                                 rows_per_warp,
  input logic  [       HOLDERS-1:0][        SOURCES-1:0][$clog2(MRF_BANKS)-1:0] hold_bank,
  input issue_t [      HOLDERS-1:0]                                 hold_inst,
  input logic                                                       any_blocked,
  input logic  [       ISSUE_W-1:0]                                 accept,
  input logic  [       ISSUE_W-1:0]                                 accept_collector,
  input logic  [       ISSUE_W-1:0][$clog2(HOLDERS)-1:0]            accept_holder,
  input logic  [       ISSUE_W-1:0][        SOURCES-1:0][BEATS-1:0] accept_pend,
  input beat_t [       HOLDERS-1:0]                                 hold_beat,
  input logic  [     MRF_BANKS-1:0]                                 ret_valid,
  input logic  [     MRF_BANKS-1:0][$clog2(HOLDERS)-1:0]            ret_holder,
  input logic  [     MRF_BANKS-1:0][1:0]                            ret_source,
  input beat_t [     MRF_BANKS-1:0]                                 ret_beat,
  input lane_data_t [    UNITS-1:0][        SOURCES-1:0]            unit_operand,
  input logic  [       HOLDERS-1:0][        SOURCES-1:0][MRF_ROW_W-1:0] hold_row
);

  // Read rows place the beat with an OR, which needs whole beats per warp
  assert property (@(posedge clk) disable iff (!rst_n) (rows_per_warp & 7'(BEATS - 1)) == '0)
  else $error("aby_mrf: %0d rows per warp is not a multiple of the beats", rows_per_warp);

  // Write queue occupancy
  assert property (@(posedge clk) disable iff (!rst_n) wq_count <= ($clog2(
    WQ_DEPTH
  ) + 1)'(WQ_DEPTH) && wq_count == $countones(
    wq_entry_valid
  ))
  else $error("aby_mrf: write queue count %0d disagrees with its entries", wq_count);

  // One access per logical bank per cycle
  for (genvar b = 0; b < MRF_BANKS; b++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) $countones(
      {write_grant[b], bank_read[b], dbg_grant[b]}
    ) <= 1)
    else $error("aby_mrf: bank %0d granted twice", b);
  end

  // Bank arbitration: writes first when the queue is over half full or a
  // read waits on a queued write, reads first otherwise
  for (genvar b = 0; b < MRF_BANKS; b++) begin : g_arbiter
    assert property (@(posedge clk) disable iff (!rst_n)
      write_req[b] && write_first |-> write_grant[b])
    else $error("aby_mrf: bank %0d withheld a write that goes first", b);
    assert property (@(posedge clk) disable iff (!rst_n)
      read_any[b] && !write_first |-> !write_grant[b] && bank_read[b])
    else $error("aby_mrf: bank %0d did not serve a read that goes first", b);
  end

  // A read of a register never passes a queued write of it
  for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_search
    for (genvar h = 0; h < HOLDERS; h++) begin : g_holder
      for (genvar j = 0; j < SOURCES; j++) begin : g_source
        assert property (@(posedge clk) disable iff (!rst_n)
          read_grant[h][j] && wq_entry_valid[e] |->
          wq_entry_warp[e] != hold_warp[h] || wq_entry_rd[e] != hold_src[h][j])
        else $error("aby_mrf: holder %0d read register %0d past a queued write", h, hold_src[h][j]);
      end
    end
    assert property (@(posedge clk) disable iff (!rst_n)
      (|dbg_grant) && wq_entry_valid[e] |-> wq_entry_warp[e] != dbg_warp || wq_entry_rd[e] != dbg_reg)
    else $error("aby_mrf: debug read passed a queued write");
  end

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
    end
    assert property (@(posedge clk) disable iff (!rst_n)
      hold_pend[h] != '0 |-> hold_valid[h] && hold_beat[h] == '0)
    else $error("aby_mrf: holder %0d has reads pending after a dispatch", h);

    // Rows and banks of a held instruction's sources
    for (genvar j = 0; j < SOURCES; j++) begin : g_source
      assert property (@(posedge clk) disable iff (!rst_n)
        hold_valid[h] |-> hold_bank[h][j] == $clog2(MRF_BANKS)'(hold_warp[h] + hold_src[h][j])
                          && hold_row[h][j] == MRF_ROW_W'(MRF_ROW_W'(hold_warp[h]) *
                          MRF_ROW_W'(rows_per_warp) + MRF_ROW_W'(hold_src[h][j] >>
                          $clog2(MRF_BANKS)) * MRF_ROW_W'(BEATS)))
      else $error("aby_mrf: holder %0d source %0d row or bank disagrees with its register", h, j);
    end
  end

  // A read return belongs to a held collector that has not dispatched, on
  // the bank of its source
  for (genvar b = 0; b < MRF_BANKS; b++) begin : g_return
    assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid[b] |-> int'(ret_holder[b]) < COLLECTORS && int'(ret_source[b]) < SOURCES &&
                       hold_valid[ret_holder[b]] && hold_beat[ret_holder[b]] == '0 &&
                       hold_bank[ret_holder[b]][ret_source[b]] == $clog2(MRF_BANKS)'(b) &&
                       !hold_pend[ret_holder[b]][ret_source[b]][ret_beat[b]])
    else $error("aby_mrf: bank %0d returns to holder %0d out of turn", b, ret_holder[b]);
  end

  // A holder leaves only after all of its reads
  for (genvar h = 0; h < HOLDERS; h++) begin : g_holder
    assert property (@(posedge clk) disable iff (!rst_n) hold_release[h] |-> hold_pend[h] == '0)
    else $error("aby_mrf: holder %0d released with reads pending", h);
  end

  // A collector is taken only when it was free at the start of the cycle
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_accept
    assert property (@(posedge clk) disable iff (!rst_n)
      accept[i] && accept_collector[i] |-> !hold_valid[accept_holder[i]])
    else $error("aby_mrf: lane %0d took collector %0d while it was held", i, accept_holder[i]);
  end

  // A collector freed in a cycle is taken from the next cycle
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

  // Operand arrival, kept apart from the design: set at the accept for every
  // row that needs no read and when a read returns
  logic [HOLDERS-1:0][SOURCES-1:0][BEATS-1:0] arrived;
  logic [HOLDERS-1:0][SOURCES-1:0][BEATS-1:0] returning;

  always_comb begin
    returning = '0;
    for (int b = 0; b < MRF_BANKS; b++) begin
      if (ret_valid[b]) begin
        returning[ret_holder[b]][ret_source[b]][ret_beat[b]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived <= '0;
    end else begin
      arrived <= arrived | returning;
      for (int i = 0; i < ISSUE_W; i++) begin
        if (accept[i]) begin
          arrived[accept_holder[i]] <= ~accept_pend[i];
        end
      end
    end
  end

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    // Dispatch in issue order within a warp
    for (genvar k = 0; k < HOLDERS; k++) begin : g_older
      assert property (@(posedge clk) disable iff (!rst_n)
        unit_valid[u] && k != int'(unit_holder[u]) && hold_valid[k] &&
        hold_warp[k] == hold_warp[unit_holder[u]] |-> !older[k][unit_holder[u]])
      else $error("aby_mrf: unit %0d dispatch passes an older instruction of its warp", u);
    end

    // Every operand of an offered beat has arrived or arrives in that cycle
    for (genvar j = 0; j < SOURCES; j++) begin : g_source
      assert property (@(posedge clk) disable iff (!rst_n)
        unit_valid[u] |-> arrived[unit_holder[u]][j][hold_beat[unit_holder[u]]] ||
                          returning[unit_holder[u]][j][hold_beat[unit_holder[u]]])
      else $error("aby_mrf: unit %0d offered holder %0d before source %0d arrived", u,
                  unit_holder[u], j);
    end

    // A refused beat is offered again with the same operands
    assert property (@(posedge clk) disable iff (!rst_n)
      unit_valid[u] && !unit_ready[u] |=> $stable(unit_operand[u]))
    else $error("aby_mrf: unit %0d operands changed under a refused offer", u);

    // A beat offered to a unit stays until taken
    assert property (@(posedge clk) disable iff (!rst_n)
      unit_valid[u] && !unit_ready[u] |=> unit_valid[u] && $stable(
      unit_holder[u]
    ))
    else $error("aby_mrf: unit %0d beat withdrawn", u);
  end

  // Cover points
  logic same_bank_sources;
  logic direct_dispatch;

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
  end

  // verilator lint_off UNUSEDSIGNAL
  covergroup mrf_cover @(posedge clk);
    option.per_instance = 0;
    one_register_bank: coverpoint same_bank_sources iff (rst_n) {bins hit = {1'b1};}
    read_waits_queue: coverpoint any_blocked iff (rst_n) {bins hit = {1'b1};}
    direct_dispatch: coverpoint direct_dispatch iff (rst_n) {bins hit = {1'b1};}
    queue_full: coverpoint wq_count iff (rst_n) {bins full = {WQ_DEPTH};}
  endgroup

  mrf_cover cover_mrf = new();
  // verilator lint_on UNUSEDSIGNAL

endmodule

bind aby_mrf aby_mrf_checker #(
  .WQ_DEPTH(WQ_DEPTH)
) u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .hold_valid    (hold_valid),
  .hold_warp     (hold_warp),
  .hold_pend     (hold_pend),
  .hold_release  (hold_release),
  .older         (older),
  .unit_valid    (unit_valid),
  .unit_ready    (unit_ready),
  .unit_holder   (unit_holder),
  .write_grant   (write_grant),
  .bank_read     (bank_read),
  .dbg_grant     (dbg_grant),
  .wq_count      (wq_count),
  .wq_entry_valid(wq_entry_valid),
  .wq_entry_warp (wq_entry_warp),
  .wq_entry_rd   (wq_entry_rd),
  .hold_src      (hold_src),
  .read_grant    (read_grant),
  .write_req     (write_req),
  .read_any      (read_any),
  .write_first   (write_first),
  .dbg_warp      (dbg_warp),
  .dbg_reg       (dbg_reg),
  .rows_per_warp (ctx.kparam.rows_per_warp),
  .hold_bank     (hold_bank),
  .hold_inst     (hold_inst),
  .any_blocked   (any_blocked),
  .accept        (accept),
  .accept_collector(accept_collector),
  .accept_holder (accept_holder),
  .accept_pend   (accept_pend),
  .hold_beat     (hold_beat),
  .ret_valid     (ret_valid),
  .ret_holder    (ret_holder),
  .ret_source    (ret_source),
  .ret_beat      (ret_beat),
  .unit_operand  (unit_operand),
  .hold_row      (hold_row)
);
