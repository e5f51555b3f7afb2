// Assertions for aby_fetch, bound into every instance
module aby_fetch_checker
  import aby_pkg::*;
#(
    parameter int unsigned BANKS = 2,
    parameter int unsigned FILLS = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                                      fill_req_valid,
    input logic                                      fill_req_ready,
    input logic [LINE_ADDR_W-1:0]                    fill_req_line,
    input logic                                      fill_resp_valid,
    input logic [            1:0]                    fill_resp_beat,
    input logic                                      fill_resp_last,
    input logic                                      icache_idle,
    input logic [$clog2(FILLS):0]                    fill_count,
    input logic [      FILLS-1:0]                    fill_valid,
    input logic [      WARPS-1:0]                    waiting,
    input logic [      WARPS-1:0][$clog2(FILLS)-1:0] wait_fill,
    input logic                                      lookup_ready,
    input logic                                      halt_req,

    input logic  [ISSUE_W-1:0]      pop_valid,
    input warp_t [ISSUE_W-1:0]      pop_warp,
    input logic  [  WARPS-1:0]      head_valid,
    input uop_t  [  WARPS-1:0]      head,
    input logic  [  WARPS-1:0]      active,
    input logic  [  WARPS-1:0]      started,
    input logic  [  WARPS-1:0][1:0] occupancy,
    input logic  [  WARPS-1:0][1:0] inflight,
    input logic  [  WARPS-1:0]      flush,
    input word_t [  WARPS-1:0]      flush_pc,
    input logic  [  WARPS-1:0]      release_guess,
    input logic  [  WARPS-1:0]      ctrl_pending,
    input logic  [  WARPS-1:0]      guess_held,
    input logic  [  WARPS-1:0]      refill,

    input logic  [BANKS-1:0][WARPS-1:0] grant,
    input logic  [BANKS-1:0][WARPS-1:0] request,
    input logic  [BANKS-1:0]            f2_valid,
    input warp_t [BANKS-1:0]            f2_warp,
    input logic  [BANKS-1:0]            d_valid,
    input warp_t [BANKS-1:0]            d_warp,
    input logic  [BANKS-1:0]            write_valid,
    input logic  [BANKS-1:0]            write_pair
);

  localparam int unsigned ENTRIES = 2;
  localparam logic [1:0] LAST_BEAT = 2'(AXI_BEATS_PER_LINE - 1);

  // Fill handshake
  logic fill_outstanding;
  logic [1:0] next_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_outstanding <= 1'b0;
      next_beat <= '0;
    end else begin
      if (fill_req_valid && fill_req_ready) begin
        fill_outstanding <= 1'b1;
      end
      if (fill_resp_valid) begin
        next_beat <= next_beat + 1'b1;
        if (fill_resp_last) begin
          fill_outstanding <= 1'b0;
        end
      end
    end
  end

  a_fill_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_req_valid && !fill_req_ready |=> fill_req_valid && $stable(
      fill_req_line
  ))
  else $error("ifill request dropped or changed before it was accepted");

  a_fill_one_line :
  assert property (@(posedge clk) disable iff (!rst_n) fill_req_valid |-> !fill_outstanding)
  else $error("second ifill request while a line is outstanding");

  a_fill_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) fill_resp_valid |-> fill_outstanding)
  else $error("ifill response without a request");

  a_fill_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_resp_valid |-> (fill_resp_beat == next_beat)
      && (fill_resp_last == (fill_resp_beat == LAST_BEAT)))
  else $error("ifill beats out of order");

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    icache_idle |-> !fill_outstanding && !fill_req_valid)
  else $error("icache_idle with a fill outstanding");

  // Fill table and bank sharing
  a_fill_table :
  assert property (@(posedge clk) disable iff (!rst_n) fill_count <= ($clog2(FILLS) + 1)'(FILLS))
  else $error("fill table overflow");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) icache_idle == (fill_count == '0))
  else $error("icache_idle disagrees with the fill table");

  a_no_pick_in_write :
  assert property (@(posedge clk) disable iff (!rst_n) !lookup_ready |-> (grant == '0))
  else $error("lookup granted while a fill writes the banks");

  a_halt_stops_fetch :
  assert property (@(posedge clk) disable iff (!rst_n) halt_req |-> (grant == '0))
  else $error("fetch picked a warp while halt was requested");

  // Refills go ahead of ordinary fetches in their bank
  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    a_refill_first :
    assert property (@(posedge clk) disable iff (!rst_n)
      ((request[b] & refill) != '0) && (grant[b] != '0) |-> ((grant[b] & refill) != '0))
    else $error("bank %0d served an ordinary fetch ahead of a refill", b);
  end

  // Pops
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_pop
    a_pop_valid_head :
    assert property (@(posedge clk) disable iff (!rst_n) pop_valid[i] |-> head_valid[pop_warp[i]])
    else $error("pop of warp %0d with an empty buffer", pop_warp[i]);

    for (genvar j = i + 1; j < ISSUE_W; j++) begin : g_pair
      a_pop_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
        pop_valid[i] && pop_valid[j] |-> pop_warp[i] != pop_warp[j])
      else $error("two pops of warp %0d in one cycle", pop_warp[i]);
    end
  end

  // Per-warp buffer and ordering
  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    logic [31:0] expect_pc;
    logic expect_known;
    logic ctrl_wait;
    logic popped;
    logic [BANKS-1:0] in_pipe;
    logic [BANKS-1:0] pair_write;
    logic [BANKS-1:0] granted;

    always_comb begin
      popped = 1'b0;
      for (int i = 0; i < ISSUE_W; i++) begin
        if (pop_valid[i] && (pop_warp[i] == warp_t'(w))) begin
          popped = 1'b1;
        end
      end
      for (int b = 0; b < BANKS; b++) begin
        in_pipe[b] = (f2_valid[b] && (f2_warp[b] == warp_t'(w)))
          || (d_valid[b] && (d_warp[b] == warp_t'(w)));
        pair_write[b] = write_valid[b] && write_pair[b] && (d_warp[b] == warp_t'(w));
        granted[b] = grant[b][w];
      end
    end

    // Next PC the warp must present: the restart PC, then sequential. Behind
    // a popped control instruction it is known only from the redirect.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        expect_pc <= '0;
        expect_known <= 1'b0;
        ctrl_wait <= 1'b0;
      end else if (flush[w]) begin
        expect_pc <= flush_pc[w];
        expect_known <= 1'b1;
        ctrl_wait <= 1'b0;
      end else if (release_guess[w]) begin
        expect_pc <= head[w].pc;
        expect_known <= 1'b1;
        ctrl_wait <= 1'b0;
      end else if (popped) begin
        expect_pc <= head[w].pc + 32'd4;
        expect_known <= !head[w].is_ctrl;
        ctrl_wait <= head[w].is_ctrl;
      end
    end

    a_head_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      head_valid[w] |-> expect_known && (head[w].pc == expect_pc))
    else $error("warp %0d head pc %h, expected %h", w, head[w].pc, expect_pc);

    a_no_speculation :
    assert property (@(posedge clk) disable iff (!rst_n) ctrl_wait |-> !head_valid[w])
    else $error("warp %0d shows a head before its control instruction resolved", w);

    a_keep_next_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) release_guess[w] |=> head_valid[w])
    else $error("warp %0d kept guess not at the head in the next cycle", w);

    a_keep_held :
    assert property (@(posedge clk) disable iff (!rst_n)
      release_guess[w] |-> guess_held[w] && (occupancy[w] == 2'd1))
    else $error("warp %0d released a guess it does not hold", w);

    a_held_pending :
    assert property (@(posedge clk) disable iff (!rst_n) guess_held[w] |-> ctrl_pending[w])
    else $error("warp %0d holds a guess without a control wait", w);

    a_flush_drops :
    assert property (@(posedge clk) disable iff (!rst_n)
      flush[w] |=> !head_valid[w] && (in_pipe == '0))
    else $error("warp %0d keeps instructions from before its restart", w);

    a_waiter_has_fill :
    assert property (@(posedge clk) disable iff (!rst_n) waiting[w] |-> fill_valid[wait_fill[w]])
    else $error("warp %0d waits for a fill that is no longer in the table", w);

    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) occupancy[w] + inflight[w] <= 2'(ENTRIES))
    else $error("warp %0d buffer overbooked", w);

    a_pair_empty :
    assert property (@(posedge clk) disable iff (!rst_n) (pair_write != '0) |-> occupancy[w] == '0)
    else $error("warp %0d pair written into a non-empty buffer", w);

    a_one_guess :
    assert property (@(posedge clk) disable iff (!rst_n)
      guess_held[w] && (occupancy[w] == 2'd1) |-> (inflight[w] == '0))
    else $error("warp %0d fetched past its held guess", w);

    a_fetch_active :
    assert property (@(posedge clk) disable iff (!rst_n)
      (granted != '0) |-> active[w] && started[w])
    else $error("warp %0d fetched while inactive", w);

    a_one_bank :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(granted))
    else $error("warp %0d picked by both banks", w);
  end

endmodule

bind aby_fetch aby_fetch_checker #(
    .BANKS(BANKS),
    .FILLS(FILLS)
) u_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .fill_req_valid (ifill.req_valid),
    .fill_req_ready (ifill.req_ready),
    .fill_req_line  (ifill.req_line),
    .fill_resp_valid(ifill.resp_valid),
    .fill_resp_beat (ifill.resp_beat),
    .fill_resp_last (ifill.resp_last),
    .icache_idle    (cache_idle),
    .fill_count     (u_icache.fill_count),
    .fill_valid     (u_icache.fill_valid),
    .waiting        (waiting),
    .wait_fill      (wait_fill),
    .lookup_ready   (lookup_ready),
    .halt_req       (ctx.halt_req),
    .pop_valid      (ibuf.pop_valid),
    .pop_warp       (ibuf.pop_warp),
    .head_valid     (ibuf.head_valid),
    .head           (ibuf.head),
    .active         (ibuf.active),
    .started        (started),
    .occupancy      (occupancy),
    .inflight       (inflight),
    .flush          (flush),
    .flush_pc       (flush_pc),
    .release_guess  (release_guess),
    .ctrl_pending   (ctrl_pending),
    .guess_held     (guess_held),
    .refill         (refill),
    .grant          (grant),
    .request        (request),
    .f2_valid       (f2_valid),
    .f2_warp        (f2_warp),
    .d_valid        (d_valid),
    .d_warp         (d_warp),
    .write_valid    (write_valid),
    .write_pair     (write_pair)
);
