// Invariants across the parts of aby_mrf, bound into it
module aby_mrf_checker
  import aby_pkg::*;
  import aby_mrf_pkg::*;
#(
  parameter int unsigned HOLDERS = MRF_HOLDERS,
  parameter int unsigned SOURCES = MRF_SOURCES,
  parameter int unsigned UNITS = MRF_UNITS,
  parameter int unsigned WQ_DEPTH = MRF_WQ_DEPTH
) (
  input logic                                                clk,
  input logic                                                rst_n,
  input logic        [ HOLDERS-1:0]                          hold_valid,
  input warp_t       [ HOLDERS-1:0]                          hold_warp,
  input reg_t        [ HOLDERS-1:0][SOURCES-1:0]             hold_src,
  input beat_t       [ HOLDERS-1:0]                          hold_beat,
  input logic        [ HOLDERS-1:0][SOURCES-1:0][BEATS-1:0]  hold_pend,
  input mrf_bank_t   [ HOLDERS-1:0][SOURCES-1:0]             hold_bank,
  input logic        [ HOLDERS-1:0][SOURCES-1:0]             read_grant,
  input logic        [$clog2(WQ_DEPTH):0]                    wq_count,
  input logic        [WQ_DEPTH-1:0]                          wq_entry_valid,
  input warp_t       [WQ_DEPTH-1:0]                          wq_entry_warp,
  input reg_t        [WQ_DEPTH-1:0]                          wq_entry_rd,
  input logic        [   WARPS-1:0]                          wq_busy,
  input logic        [   WARPS-1:0]                          wq_busy_q,
  input logic        [MRF_WRITE_PORTS-1:0]                   push,
  input warp_t       [MRF_WRITE_PORTS-1:0]                   push_warp,
  input logic        [ ISSUE_W-1:0]                          accept,
  input mrf_holder_t [ ISSUE_W-1:0]                          accept_holder,
  input logic        [ ISSUE_W-1:0][SOURCES-1:0][BEATS-1:0]  accept_pend,
  input logic        [MRF_BANKS-1:0]                         ret_valid,
  input mrf_holder_t [MRF_BANKS-1:0]                         ret_holder,
  input logic        [MRF_BANKS-1:0][MRF_SOURCE_W-1:0]       ret_source,
  input beat_t       [MRF_BANKS-1:0]                         ret_beat,
  input logic        [   UNITS-1:0]                          unit_valid,
  input mrf_holder_t [   UNITS-1:0]                          unit_holder
);

  // Write queue occupancy
  assert property (@(posedge clk) disable iff (!rst_n) wq_count <= ($clog2(
    WQ_DEPTH
  ) + 1)'(WQ_DEPTH) && wq_count == $countones(
    wq_entry_valid
  ))
  else $error("aby_mrf: write queue count %0d disagrees with its entries", wq_count);

  // The registered busy bits never hide a queued write. A credit push is in
  // the queue's view in the cycle it lands, and the registered bits take it
  // from the next cycle on, as they took an accepted push before.
  logic [WARPS-1:0] landing;

  always_comb begin
    landing = '0;
    for (int k = 0; k < MRF_WRITE_PORTS; k++) begin
      if (push[k]) begin
        landing[push_warp[k]] = 1'b1;
      end
    end
  end

  for (genvar w = 0; w < WARPS; w++) begin : g_busy
    assert property (@(posedge clk) disable iff (!rst_n) wq_busy[w] |-> wq_busy_q[w] || landing[w])
    else $error("aby_mrf: warp %0d has queued writes but is reported idle", w);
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
  end

  // A read return belongs to a held collector that has not dispatched, on
  // the bank of its source
  for (genvar b = 0; b < MRF_BANKS; b++) begin : g_return
    assert property (@(posedge clk) disable iff (!rst_n)
      ret_valid[b] |-> int'(ret_holder[b]) < COLLECTORS && int'(ret_source[b]) < SOURCES &&
                       hold_valid[ret_holder[b]] && hold_beat[ret_holder[b]] == '0 &&
                       hold_bank[ret_holder[b]][ret_source[b]] == MRF_BANK_W'(b) &&
                       !hold_pend[ret_holder[b]][ret_source[b]][ret_beat[b]])
    else $error("aby_mrf: bank %0d returns to holder %0d out of turn", b, ret_holder[b]);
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

  // Every operand of a picked beat has arrived or arrives in that cycle
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    for (genvar j = 0; j < SOURCES; j++) begin : g_source
      assert property (@(posedge clk) disable iff (!rst_n)
        unit_valid[u] |-> arrived[unit_holder[u]][j][hold_beat[unit_holder[u]]] ||
                          returning[unit_holder[u]][j][hold_beat[unit_holder[u]]])
      else $error("aby_mrf: unit %0d picked holder %0d before source %0d arrived", u,
                  unit_holder[u], j);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  covergroup mrf_cover @(posedge clk);
    option.per_instance = 0;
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
  .hold_src      (hold_src),
  .hold_beat     (hold_beat),
  .hold_pend     (hold_pend),
  .hold_bank     (hold_bank),
  .read_grant    (read_grant),
  .wq_count      (wq_count),
  .wq_entry_valid(wq_entry_valid),
  .wq_entry_warp (wq_entry_warp),
  .wq_entry_rd   (wq_entry_rd),
  .wq_busy       (wq_busy),
  .wq_busy_q     (wq_busy_q),
  .push          (push),
  .push_warp     (push_warp),
  .accept        (accept),
  .accept_holder (accept_holder),
  .accept_pend   (accept_pend),
  .ret_valid     (ret_valid),
  .ret_holder    (ret_holder),
  .ret_source    (ret_source),
  .ret_beat      (ret_beat),
  .unit_valid    (unit_valid),
  .unit_holder   (unit_holder)
);
