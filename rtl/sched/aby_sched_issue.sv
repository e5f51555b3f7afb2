// Greedy-then-oldest issue pickers and the issue output registers. Slot 0 takes
// integer, divide and memory instructions and slot 1 the FP lanes in the large
// build, and the small build has slot 0 for every unit. Every picker works on
// this cycle's ready bits, so a warp can issue in the cycle its head arrives or
// its control instruction resolves. The winners leave as one-hot grants, and
// every select behind them is an AND-OR tree.
module aby_sched_issue
  import aby_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  uop_t            [  WARPS-1:0]            head,
    input  logic            [  WARPS-1:0]            can_issue,
    input  logic            [  WARPS-1:0]            popping,
    input  logic                                     halting,
    input  logic            [  WARPS-1:0]            overdue,
    input  logic            [  WARPS-1:0][WARPS-1:0] launch_older,
    input  logic            [  WARPS-1:0][WARPS-1:0] issue_older,
    input  mask_t           [  WARPS-1:0]            active_mask,
    input  seq_t            [  WARPS-1:0]            seq,
    input  logic            [  WARPS-1:0]            has_slot,
    input  rfc_slot_t       [  WARPS-1:0]            slot_of,
    output logic            [ISSUE_W-1:0]            pick_valid,
    output warp_t           [ISSUE_W-1:0]            pick_warp,
    output logic            [  WARPS-1:0]            picked,
    output logic            [  WARPS-1:0]            waiting,
           aby_issue_if.src                          issue
);

  // Output registers
  logic   [ISSUE_W-1:0] out_valid;
  issue_t [ISSUE_W-1:0] out_inst;
  logic   [ISSUE_W-1:0] pick_enable;

  assign pick_enable = ~out_valid | issue.ready;

  // A warp whose instruction waits in one slot's output register does not
  // issue into the other, so that the instructions of a warp leave in issue
  // order. The oldest and overdue pickers take the output register as it
  // stands, which keeps issue.ready off their request vectors. The greedy
  // check also knows whether the waiting instruction leaves in this cycle.
  logic [ISSUE_W-1:0][WARPS-1:0] held_any;
  logic [ISSUE_W-1:0][WARPS-1:0] held_now;

  always_comb begin
    held_any = '0;
    held_now = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      for (int other = 0; other < ISSUE_W; other++) begin
        if (other != s && out_valid[other]) begin
          held_any[s][out_inst[other].warp] = 1'b1;
          if (!issue.ready[other]) begin
            held_now[s][out_inst[other].warp] = 1'b1;
          end
        end
      end
    end
  end

  // Ready per slot
  logic [ISSUE_W-1:0][WARPS-1:0] issuable;
  logic [ISSUE_W-1:0][WARPS-1:0] candidate;

  always_comb begin
    for (int s = 0; s < ISSUE_W; s++) begin
      for (int w = 0; w < WARPS; w++) begin
        if (ISSUE_W == 1) begin
          issuable[s][w] = can_issue[w];
        end else begin
          issuable[s][w] = can_issue[w] && ((head[w].unit == UNIT_FPU) == (s == 1));
        end
      end
      candidate[s] = issuable[s] & ~held_any[s];
    end
    waiting = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      waiting |= candidate[s] & {WARPS{pick_enable[s]}};
    end
  end

  // Pickers
  logic [ISSUE_W-1:0][WARPS-1:0] starving;
  logic [ISSUE_W-1:0][WARPS-1:0] oldest;
  logic [ISSUE_W-1:0][WARPS-1:0] longest_idle;
  logic [ISSUE_W-1:0][WARPS-1:0] grant;
  logic [ISSUE_W-1:0][WARPS-1:0] last_onehot;

  always_comb begin
    for (int s = 0; s < ISSUE_W; s++) begin
      starving[s] = candidate[s] & overdue;
    end
  end

  // Ordering the overdue warps by launch would let older warps that are all
  // overdue keep the youngest one out for good
  for (genvar s = 0; s < ISSUE_W; s++) begin : g_pick
    logic greedy;
    logic use_starving;
    logic use_greedy;
    logic use_oldest;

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

    // Greedy warp, held as a one-hot so that its check is an AND-OR
    assign greedy = |(last_onehot[s] & issuable[s] & ~held_now[s]);

    assign use_starving = |starving[s];
    assign use_greedy = !use_starving && greedy;
    assign use_oldest = !use_starving && !greedy;

    assign pick_valid[s] = (use_starving || greedy || (candidate[s] != '0)) && pick_enable[s]
                         && !halting;

    always_comb begin
      grant[s] = ({WARPS{use_starving}} & longest_idle[s]) | ({WARPS{use_greedy}} & last_onehot[s])
               | ({WARPS{use_oldest}} & oldest[s]);
      grant[s] &= {WARPS{pick_valid[s]}};
    end

    assign pick_warp[s] = warp_onehot_index(grant[s]);
  end

  always_comb begin
    picked = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      picked |= grant[s];
    end
  end

  // Picked instruction, an AND-OR tree over the warps, pairwise by level
  issue_t [ISSUE_W-1:0] pick_inst;

  always_comb begin
    for (int s = 0; s < ISSUE_W; s++) begin
      issue_t [WARPS-1:0] masked;
      for (int w = 0; w < WARPS; w++) begin
        masked[w] = '{
            uop: head[w],
            warp: warp_t'(w),
            seq: seq[w],
            mask: active_mask[w],
            has_slot: has_slot[w],
            slot: slot_of[w]
        };
        masked[w] &= {$bits(issue_t) {grant[s][w]}};
      end
      for (int span = 1; span < WARPS; span = span * 2) begin
        for (int w = 0; w + span < WARPS; w = w + 2 * span) begin
          masked[w] |= masked[w+span];
        end
      end
      pick_inst[s] = masked[0];
    end
  end

  // Issue registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid   <= '0;
      last_onehot <= '0;
    end else begin
      for (int s = 0; s < ISSUE_W; s++) begin
        if (pick_enable[s]) begin
          out_valid[s] <= pick_valid[s];
        end
        // A pick that stands in while the greedy warp waits for its pop
        // leaves the greedy warp in place
        if (pick_valid[s] && (last_onehot[s] & popping) == '0) begin
          last_onehot[s] <= grant[s];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < ISSUE_W; s++) begin
      if (pick_valid[s]) begin
        out_inst[s] <= pick_inst[s];
      end
    end
  end

  assign issue.valid = out_valid;
  assign issue.inst  = out_inst;

endmodule
