// Greedy-then-oldest issue pickers and the issue output registers. Slot 0 takes
// integer, divide and memory instructions and slot 1 the FP lanes in the large
// build, and the small build has slot 0 for every unit. The oldest and the
// overdue pickers work on a ready set computed a cycle ahead, so only the
// greedy warp of each slot is checked against the current head.
module aby_sched_issue
  import aby_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  uop_t            [  WARPS-1:0]            head,
    input  logic            [  WARPS-1:0]            can_issue,
    input  logic            [  WARPS-1:0]            ready_next,
    input  logic            [  WARPS-1:0]            eligible,
    input  logic            [  WARPS-1:0]            killed,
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
    output uop_t            [ISSUE_W-1:0]            pick_uop,
    output logic            [  WARPS-1:0]            picked,
    output logic            [  WARPS-1:0]            waiting,
    output logic            [ISSUE_W-1:0][WARPS-1:0] issuable,
    output logic            [ISSUE_W-1:0][WARPS-1:0] candidate,
           aby_issue_if.src                          issue
);

  // Output registers
  logic   [ISSUE_W-1:0] out_valid;
  issue_t [ISSUE_W-1:0] out_inst;
  logic   [ISSUE_W-1:0] pick_enable;

  assign pick_enable = ~out_valid | issue.ready;

  // A warp whose instruction waits in one slot's output register does not
  // issue into the other, so that the instructions of a warp leave in issue
  // order. The registered pickers take the output register as it stands,
  // which keeps issue.ready off their path. The greedy check also knows
  // whether the waiting instruction leaves in this cycle.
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

  // Ready per slot, now and for the next cycle
  logic [ISSUE_W-1:0][WARPS-1:0] issuable_next;
  logic [ISSUE_W-1:0][WARPS-1:0] ready_q;

  always_comb begin
    for (int s = 0; s < ISSUE_W; s++) begin
      for (int w = 0; w < WARPS; w++) begin
        if (ISSUE_W == 1) begin
          issuable[s][w] = can_issue[w];
          issuable_next[s][w] = ready_next[w];
        end else begin
          issuable[s][w] = can_issue[w] && ((head[w].unit == UNIT_FPU) == (s == 1));
          issuable_next[s][w] = ready_next[w] && ((head[w].unit == UNIT_FPU) == (s == 1));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      for (int s = 0; s < ISSUE_W; s++) begin
        ready_q[s] <= issuable_next[s] & ~picked;
      end
    end
  end

  // A registered ready warp can have changed only through its pool, a
  // demotion start or a stop, which eligible gives from flops, or through a
  // kill, which is checked on the winner
  always_comb begin
    for (int s = 0; s < ISSUE_W; s++) begin
      candidate[s] = ready_q[s] & eligible & ~held_any[s];
    end
    waiting = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      waiting |= issuable[s] & ~held_any[s] & {WARPS{pick_enable[s]}};
    end
  end

  // Pickers
  logic      [ISSUE_W-1:0][WARPS-1:0] starving;
  logic      [ISSUE_W-1:0][WARPS-1:0] oldest;
  logic      [ISSUE_W-1:0][WARPS-1:0] longest_idle;
  logic      [ISSUE_W-1:0][WARPS-1:0] grant;
  logic      [ISSUE_W-1:0]            last_valid;
  warp_t     [ISSUE_W-1:0]            last_warp;
  seq_t      [ISSUE_W-1:0]            pick_seq;
  mask_t     [ISSUE_W-1:0]            pick_mask;
  logic      [ISSUE_W-1:0]            pick_has_slot;
  rfc_slot_t [ISSUE_W-1:0]            pick_slot;

  always_comb begin
    for (int s = 0; s < ISSUE_W; s++) begin
      starving[s] = candidate[s] & overdue;
    end
  end

  // Ordering the overdue warps by launch would let older warps that are all
  // overdue keep the youngest one out for good
  for (genvar s = 0; s < ISSUE_W; s++) begin : g_pick
    logic  greedy;
    logic  use_starving;
    logic  use_oldest;
    logic  winner_killed;
    warp_t oldest_warp;
    warp_t idle_warp;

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

    assign oldest_warp = warp_onehot_index(oldest[s]);
    assign idle_warp = warp_onehot_index(longest_idle[s]);

    // Same-cycle check of the greedy warp
    assign greedy = last_valid[s] && issuable[s][last_warp[s]] && !held_now[s][last_warp[s]];

    assign use_starving = starving[s] != '0;
    assign use_oldest = !use_starving && !greedy && (candidate[s] != '0);

    // A warp killed in this cycle may still sit in the registered set
    assign winner_killed = (use_starving && ((longest_idle[s] & killed) != '0))
                         || (use_oldest && ((oldest[s] & killed) != '0));

    always_comb begin
      pick_valid[s] = (use_starving || greedy || use_oldest) && pick_enable[s] && !halting
                    && !winner_killed;
      if (use_starving) begin
        grant[s] = longest_idle[s];
        pick_warp[s] = idle_warp;
      end else if (greedy) begin
        grant[s] = '0;
        grant[s][last_warp[s]] = 1'b1;
        pick_warp[s] = last_warp[s];
      end else begin
        grant[s] = oldest[s];
        pick_warp[s] = oldest_warp;
      end
      if (!pick_valid[s]) begin
        grant[s] = '0;
      end
      pick_uop[s] = '0;
      pick_seq[s] = '0;
      pick_mask[s] = '0;
      pick_has_slot[s] = 1'b0;
      pick_slot[s] = '0;
      for (int w = 0; w < WARPS; w++) begin
        if (grant[s][w]) begin
          pick_uop[s] |= head[w];
          pick_seq[s] |= seq[w];
          pick_mask[s] |= active_mask[w];
          pick_has_slot[s] |= has_slot[w];
          pick_slot[s] |= slot_of[w];
        end
      end
    end
  end

  always_comb begin
    picked = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      picked |= grant[s];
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
            seq: pick_seq[s],
            mask: pick_mask[s],
            has_slot: pick_has_slot[s],
            slot: pick_slot[s]
        };
      end
    end
  end

  assign issue.valid = out_valid;
  assign issue.inst  = out_inst;

endmodule
