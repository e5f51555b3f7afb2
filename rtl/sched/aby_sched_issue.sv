// Greedy-then-oldest issue pickers and the issue output registers. Slot 0 takes
// integer, divide and memory instructions and slot 1 the FP lanes in the large
// build, and the small build has slot 0 for every unit. A ready warp that has
// gone STARVE_CYCLES without issuing is taken ahead of the greedy choice, and
// among such warps the one that issued least recently goes first.
module aby_sched_issue
  import aby_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  uop_t            [  WARPS-1:0]            head,
    input  logic            [  WARPS-1:0]            can_issue,
    input  logic            [  WARPS-1:0]            overdue,
    input  logic            [  WARPS-1:0][WARPS-1:0] launch_older,
    input  logic            [  WARPS-1:0][WARPS-1:0] issue_older,
    input  mask_t           [  WARPS-1:0]            active_mask,
    input  seq_t            [  WARPS-1:0]            seq,
    input  logic            [  WARPS-1:0]            has_slot,
    input  rfc_slot_t       [  WARPS-1:0]            slot_of,
    output logic            [ISSUE_W-1:0]            pick_valid,
    output warp_t           [ISSUE_W-1:0]            pick_warp,
    output uop_t            [ISSUE_W-1:0]            pick_uop,
    output logic            [  WARPS-1:0]            picked,
    output logic            [  WARPS-1:0]            waiting,
           aby_issue_if.src                          issue
);

  function automatic warp_t first_warp(logic [WARPS-1:0] bits);
    warp_t index;
    index = '0;
    for (int w = WARPS - 1; w >= 0; w--) begin
      if (bits[w]) begin
        index = warp_t'(w);
      end
    end
    return index;
  endfunction

  // Output registers
  logic   [ISSUE_W-1:0] out_valid;
  issue_t [ISSUE_W-1:0] out_inst;
  logic   [ISSUE_W-1:0] pick_enable;

  assign pick_enable = ~out_valid | issue.ready;

  // A warp whose instruction is held in one slot does not issue into the
  // other, so that the instructions of a warp leave in issue order.
  logic [WARPS-1:0] held;

  always_comb begin
    held = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      if (out_valid[s] && !issue.ready[s]) begin
        held[out_inst[s].warp] = 1'b1;
      end
    end
  end

  // Candidates per slot
  logic  [ISSUE_W-1:0][WARPS-1:0] candidate;
  logic  [ISSUE_W-1:0][WARPS-1:0] starving;
  logic  [ISSUE_W-1:0][WARPS-1:0] oldest;
  logic  [ISSUE_W-1:0][WARPS-1:0] longest_idle;
  logic  [ISSUE_W-1:0][WARPS-1:0] grant;
  logic  [ISSUE_W-1:0]            last_valid;
  warp_t [ISSUE_W-1:0]            last_warp;

  always_comb begin
    for (int s = 0; s < ISSUE_W; s++) begin
      for (int w = 0; w < WARPS; w++) begin
        if (ISSUE_W == 1) begin
          candidate[s][w] = can_issue[w] && pick_enable[s];
        end else begin
          candidate[s][w] = can_issue[w] && pick_enable[s] && !held[w]
                          && ((head[w].unit == UNIT_FPU) == (s == 1));
        end
        starving[s][w] = candidate[s][w] && overdue[w];
      end
    end
  end

  // Pick and select the head. Ordering the starving warps by launch would let
  // older warps that are all overdue keep the youngest one out for good.
  for (genvar s = 0; s < ISSUE_W; s++) begin : g_pick
    aby_sched_oldest #(
        .N(WARPS)
    ) u_oldest (
        .older_than(launch_older),
        .request   (candidate[s]),
        .grant     (oldest[s])
    );

    aby_sched_oldest #(
        .N(WARPS)
    ) u_longest_idle (
        .older_than(issue_older),
        .request   (starving[s]),
        .grant     (longest_idle[s])
    );

    always_comb begin
      grant[s] = oldest[s];
      if (starving[s] != '0) begin
        grant[s] = longest_idle[s];
      end else if (last_valid[s] && candidate[s][last_warp[s]]) begin
        grant[s] = '0;
        grant[s][last_warp[s]] = 1'b1;
      end
      pick_valid[s] = grant[s] != '0;
      pick_warp[s]  = first_warp(grant[s]);
      pick_uop[s]   = '0;
      for (int w = 0; w < WARPS; w++) begin
        if (grant[s][w]) begin
          pick_uop[s] |= head[w];
        end
      end
    end
  end

  always_comb begin
    picked  = '0;
    waiting = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      picked |= grant[s];
      waiting |= candidate[s];
    end
  end

  // Issue registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= '0;
      last_valid <= '0;
    end else begin
      for (int s = 0; s < ISSUE_W; s++) begin
        if (pick_enable[s]) begin
          out_valid[s] <= pick_valid[s];
        end
        if (pick_valid[s]) begin
          last_valid[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ISSUE_W; s++) begin
      if (pick_valid[s]) begin
        last_warp[s] <= pick_warp[s];
        out_inst[s] <= '{
            uop: pick_uop[s],
            warp: pick_warp[s],
            seq: seq[pick_warp[s]],
            mask: active_mask[pick_warp[s]],
            has_slot: has_slot[pick_warp[s]],
            slot: slot_of[pick_warp[s]]
        };
      end
    end
  end

  assign issue.valid = out_valid;
  assign issue.inst  = out_inst;

endmodule
