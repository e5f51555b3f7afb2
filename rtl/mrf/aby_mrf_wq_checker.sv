// Ordering invariants of the MRF write queue, bound into aby_mrf_wq
module aby_mrf_wq_checker
  import aby_pkg::*;
#(
  parameter int unsigned DEPTH = MRF_WQ_DEPTH,
  parameter int unsigned PORTS = 4,
  parameter int unsigned LATE_PORTS = 2
) (
  input logic                                     clk,
  input logic                                     rst_n,
  input logic  [    PORTS-1:0]                    port_push,
  input logic  [LATE_PORTS-1:0]                   credit_valid,
  input logic  [LATE_PORTS-1:0]                   credit_used,
  input logic  [LATE_PORTS-1:0]                   promised,
  input logic  [      $clog2(DEPTH):0]            count,
  input logic  [    PORTS-1:0][$clog2(DEPTH)-1:0] port_slot,
  input logic  [    DEPTH-1:0]                    entry_valid,
  input warp_t [    DEPTH-1:0]                    entry_warp,
  input reg_t  [    DEPTH-1:0]                    entry_rd,
  input logic  [    DEPTH-1:0][        DEPTH-1:0] older,
  input logic  [    DEPTH-1:0]                    entry_late,
  input logic  [    DEPTH-1:0][$clog2(MRF_BANKS)-1:0] entry_bank,
  input logic  [LATE_PORTS-1:0]                   late_due,
  input logic  [LATE_PORTS-1:0][$clog2(DEPTH)-1:0] late_slot,
  input logic  [MRF_BANKS-1:0][        DEPTH-1:0] head_onehot,
  input logic  [MRF_BANKS-1:0]                    head_pop
);

  localparam int unsigned STAMP_W = 64;
  localparam int unsigned NB_W = $clog2(MRF_BANKS);

  typedef logic [STAMP_W-1:0] stamp_t;

  // Arrival stamps kept apart from the queue's own age matrix. An entry can
  // wait for its bank while any number of writes pass through the others, so
  // the stamps count every push in 64 bits, which never wrap in a simulation.
  stamp_t next_stamp;
  stamp_t [DEPTH-1:0] stamp;
  stamp_t [PORTS-1:0] port_stamp;

  always_comb begin
    stamp_t offset;
    offset = '0;
    for (int k = 0; k < PORTS; k++) begin
      port_stamp[k] = next_stamp + offset;
      if (port_push[k]) begin
        offset = offset + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_stamp <= '0;
    end else begin
      next_stamp <= next_stamp + stamp_t'($countones(port_push));
      for (int k = 0; k < PORTS; k++) begin
        if (port_push[k]) begin
          stamp[port_slot[k]] <= port_stamp[k];
        end
      end
    end
  end

  function automatic logic arrived_before(stamp_t a, stamp_t b);
    return a < b;
  endfunction

  // A credit port pushes only on the credit given the cycle before, and the
  // credits never promise more places than are free
  for (genvar k = 0; k < LATE_PORTS; k++) begin : g_credit
    assert property (@(posedge clk) disable iff (!rst_n) credit_valid[k] |-> credit_used[k])
    else $error("aby_mrf_wq: port %0d pushed without a credit", k);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    int'(count) + $countones(credit_used) <= DEPTH)
  else $error("aby_mrf_wq: credits in flight exceed the free entries");

  // Queue full, with this cycle's credit pushes and the places promised as
  // credits for the next cycle counted as taken
  logic full;

  assign full = int'(count) + $countones(credit_valid) + $countones(promised) == DEPTH;

  // verilator lint_off UNUSEDSIGNAL
  covergroup wq_cover @(posedge clk);
    option.per_instance = 0;
    queue_full: coverpoint full iff (rst_n) {bins full = {1'b1};}
  endgroup

  wq_cover cover_wq = new();
  // verilator lint_on UNUSEDSIGNAL

  // A push never lands on a held entry, and two ports never share one
  for (genvar k = 0; k < PORTS; k++) begin : g_push
    assert property (@(posedge clk) disable iff (!rst_n)
      port_push[k] |-> !entry_valid[port_slot[k]])
    else $error("aby_mrf_wq: port %0d pushed onto a held entry", k);
    for (genvar j = 0; j < k; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
        port_push[k] && port_push[j] |-> port_slot[k] != port_slot[j])
      else $error("aby_mrf_wq: ports %0d and %0d pushed one entry", j, k);
    end
  end

  // The age matrix orders every pair of held entries one way only
  for (genvar a = 0; a < DEPTH; a++) begin : g_age
    for (genvar b = a + 1; b < DEPTH; b++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[a] && entry_valid[b] |-> older[a][b] != older[b][a])
      else $error("aby_mrf_wq: entries %0d and %0d have no age order", a, b);
    end
  end

  // The age matrix is transitive over held entries, so every bank has one
  // oldest entry and a register's writes keep one order
  for (genvar a = 0; a < DEPTH; a++) begin : g_chain
    for (genvar b = 0; b < DEPTH; b++) begin : g_second
      for (genvar c = 0; c < DEPTH; c++) begin : g_third
        if (a != b && b != c && a != c) begin : g_triple
          assert property (@(posedge clk) disable iff (!rst_n)
            entry_valid[a] && entry_valid[b] && entry_valid[c] && older[a][b] && older[b][c]
            |-> older[a][c])
          else $error("aby_mrf_wq: age order of entries %0d, %0d, %0d is not transitive", a, b, c);
        end
      end
    end
  end

  // The $past property below also skips the first edge after a reset, where
  // $past still returns the cycle that the reset cleared
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  // An RFC push gets its data in the cycle after, never later, and a late
  // entry is exactly a push of the cycle before
  for (genvar e = 0; e < DEPTH; e++) begin : g_late
    logic due;

    always_comb begin
      due = 1'b0;
      for (int k = 0; k < LATE_PORTS; k++) begin
        if (late_due[k] && int'(late_slot[k]) == e) begin
          due = 1'b1;
        end
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n || !rst_q)
      entry_late[e] |-> entry_valid[e] && !$past(entry_late[e]))
    else $error("aby_mrf_wq: entry %0d waited more than one cycle for its data", e);

    assert property (@(posedge clk) disable iff (!rst_n) entry_late[e] == due)
    else $error("aby_mrf_wq: entry %0d late flag disagrees with the last pushes", e);

    // Bank of a held entry
    if (NB_W > 0) begin : g_map
      assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[e] |-> entry_bank[e] == NB_W'(entry_warp[e] + entry_rd[e]))
      else $error("aby_mrf_wq: entry %0d sits in the wrong bank", e);
    end
  end

  for (genvar k = 0; k < LATE_PORTS; k++) begin : g_due
    assert property (@(posedge clk) disable iff (!rst_n) late_due[k] |-> entry_valid[late_slot[k]])
    else $error("aby_mrf_wq: late data of port %0d has no entry", k);
    for (genvar j = 0; j < k; j++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
        late_due[k] && late_due[j] |-> late_slot[k] != late_slot[j])
      else $error("aby_mrf_wq: ports %0d and %0d deliver late data to one entry", j, k);
    end
  end

  for (genvar n = 0; n < MRF_BANKS; n++) begin : g_bank
    // One head per bank, holding a register of that bank
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head_onehot[n]))
    else $error("aby_mrf_wq: bank %0d has two heads", n);

    // A bank with a queued write always offers one
    logic [DEPTH-1:0] in_bank;

    for (genvar e = 0; e < DEPTH; e++) begin : g_member
      if (NB_W > 0) begin : g_map
        assign in_bank[e] = entry_valid[e] && NB_W'(entry_warp[e] + entry_rd[e]) == NB_W'(n);
      end else begin : g_one
        assign in_bank[e] = entry_valid[e];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) |in_bank |-> |head_onehot[n])
    else $error("aby_mrf_wq: bank %0d holds writes but offers none", n);

    // An entry waiting for its data retires only in the cycle the data arrives
    assert property (@(posedge clk) disable iff (!rst_n)
      head_pop[n] && (|(head_onehot[n] & entry_late)) |->
        (late_due[0] && head_onehot[n][late_slot[0]]) ||
        (LATE_PORTS > 1 && late_due[LATE_PORTS-1] && head_onehot[n][late_slot[LATE_PORTS-1]]))
    else $error("aby_mrf_wq: bank %0d retired an entry before its data arrived", n);

    for (genvar e = 0; e < DEPTH; e++) begin : g_entry
      if (NB_W > 0) begin : g_map
        assert property (@(posedge clk) disable iff (!rst_n)
          head_onehot[n][e] |-> NB_W'(entry_warp[e] + entry_rd[e]) == NB_W'(n))
        else $error("aby_mrf_wq: entry %0d retires through bank %0d", e, n);
      end

      // Two writes of one register retire in arrival order
      for (genvar i = 0; i < DEPTH; i++) begin : g_younger
        if (i != e) begin : g_pair
          assert property (@(posedge clk) disable iff (!rst_n)
            head_pop[n] && head_onehot[n][e] && entry_valid[i] && entry_warp[i] == entry_warp[e] &&
            entry_rd[i] == entry_rd[e] |-> !arrived_before(
            stamp[i], stamp[e]
          ))
          else
            $error(
              "aby_mrf_wq: write of warp %0d register %0d retired before an older one",
              entry_warp[e],
              entry_rd[e]
            );
        end
      end
    end
  end

endmodule

bind aby_mrf_wq aby_mrf_wq_checker #(
  .DEPTH     (DEPTH),
  .PORTS     (PORTS),
  .LATE_PORTS(LATE_PORTS)
) u_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .port_push  (port_push),
  .credit_valid(port_valid[LATE_PORTS-1:0]),
  .credit_used(credit_used),
  .promised   (credit),
  .count      (count_q),
  .port_slot  (port_slot),
  .entry_valid(entry_valid_q),
  .entry_warp (entry_warp_q),
  .entry_rd   (entry_rd_q),
  .older      (older_q),
  .entry_late (entry_late_q),
  .entry_bank (entry_bank_q),
  .late_due   (late_due),
  .late_slot  (late_slot),
  .head_onehot(head_onehot),
  .head_pop   (head_pop)
);
