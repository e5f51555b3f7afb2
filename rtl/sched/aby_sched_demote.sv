// Demotion choice, one start a cycle. A warp demotes itself when its head
// waits on a long-latency register or a FENCE. A barrier waiter leaves for a
// pending warp that finds the pool full, and a warp that has been active long
// enough is forced out for a pending warp that has starved.
module aby_sched_demote
  import aby_pkg::*;
#(
    parameter int unsigned WAIT_W = 7,
    parameter int unsigned STARVE_CYCLES = 64
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic  [ WARPS-1:0]             is_active,
    input  logic  [ WARPS-1:0]             is_pending,
    input  logic  [ WARPS-1:0]             demoting,
    input  logic  [ WARPS-1:0]             killed,
    input  logic  [ WARPS-1:0]             stopped,
    input  logic  [ WARPS-1:0]             bar_wait,
    input  logic  [ WARPS-1:0][WAIT_W-1:0] ready_wait,
    input  logic  [ WARPS-1:0][WAIT_W-1:0] resident,
    input  logic  [ WARPS-1:0][ WARPS-1:0] active_older,
    input  logic  [ WARPS-1:0]             demote_want,
    input  logic  [ WARPS-1:0]             promote_request,
    input  logic                           promote_valid,
    input  logic                           pool_room,
    input  logic                           halting,
    output logic  [WAIT_W-1:0]             since_promote,
    output logic                           force_demote,
    output logic                           demote_valid,
    output warp_t                          demote_warp
);

  typedef logic [$clog2(WARPS+1)-1:0] warp_count_t;

  function automatic warp_t first_warp(logic [WARPS-1:0] bits);
    return warp_onehot_index(warp_lowest(bits));
  endfunction

  // Forced demotion. A pending warp that has been ready for
  // STARVE_CYCLES while the pool is full forces out the longest-active warp,
  // because active warps spinning on shared memory never demote themselves.
  // Each starved warp gets a demotion of its own, so that one victim that
  // drains slowly holds up only the warp it was chosen for. Only a warp that
  // has been active for STARVE_CYCLES can be forced out, or with many starved
  // warps every warp would be demoted as soon as it is promoted. The starved set
  // is taken from registers only, to keep the counts off the scoreboard
  // path, and a warp that stopped being ready this cycle may count once more.
  // We force nothing while the pool still turns over by itself. Promotion
  // takes the longest-ready warp first, so a starved warp only waits for the
  // next promotion, and forcing warps out at barriers and loads on top of
  // their own demotions kept the RFC flush busy most of the time.
  logic        [WARPS-1:0] starved_pending;
  logic                    pool_stalled;
  logic        [WARPS-1:0] victim_request;
  logic        [WARPS-1:0] victim;
  warp_count_t             starved_count;
  warp_count_t             demoting_count;

  always_comb begin
    starved_count  = '0;
    demoting_count = '0;
    for (int w = 0; w < WARPS; w++) begin
      starved_pending[w] = is_pending[w] && 32'(ready_wait[w]) >= STARVE_CYCLES;
      victim_request[w]  = is_active[w] && !demoting[w] && !killed[w]
                         && 32'(resident[w]) >= STARVE_CYCLES;
      starved_count = starved_count + warp_count_t'(starved_pending[w]);
      demoting_count = demoting_count + warp_count_t'(demoting[w]);
    end
  end

  aby_sched_oldest #(
      .N(WARPS)
  ) u_victim_oldest (
      .older_than (active_older),
      .request (victim_request),
      .grant   (victim)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || promote_valid) begin
      since_promote <= '0;
    end else if (32'(since_promote) < STARVE_CYCLES) begin
      since_promote <= since_promote + 1'b1;
    end
  end

  assign pool_stalled = 32'(since_promote) >= STARVE_CYCLES;
  assign force_demote = pool_stalled && (starved_count > demoting_count) && !pool_room
                      && !halting && (victim != '0);

  // Barrier waiters keep their slots until a pending warp that could be
  // promoted finds the pool full. Then one waiter per such warp is demoted,
  // longest active first. The pending warps are counted from the previous
  // cycle's promotion requests, less the warp promoted in it. We register the
  // requests and sum them after the flops, because the sum of 48 requests
  // behind the scoreboard check of the heads did not fit in the cycle.
  logic        [WARPS-1:0] barrier_request;
  logic        [WARPS-1:0] barrier_victim;
  logic        [WARPS-1:0] promote_request_q;
  logic                    promote_valid_q;
  warp_count_t             promote_count;
  logic                    barrier_demote;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      promote_request_q <= '0;
      promote_valid_q   <= 1'b0;
    end else begin
      promote_request_q <= promote_request;
      promote_valid_q   <= promote_valid;
    end
  end

  always_comb begin
    warp_count_t [WARPS-1:0] partial;
    for (int w = 0; w < WARPS; w++) begin
      partial[w] = warp_count_t'(promote_request_q[w]);
      barrier_request[w] = is_active[w] && !demoting[w] && !killed[w] && !stopped[w] && bar_wait[w];
    end
    for (int span = 1; span < WARPS; span = span * 2) begin
      for (int w = 0; w + span < WARPS; w = w + 2 * span) begin
        partial[w] = partial[w] + partial[w+span];
      end
    end
    promote_count = partial[0] - warp_count_t'(promote_valid_q);
  end

  aby_sched_oldest #(
      .N(WARPS)
  ) u_barrier_oldest (
      .older_than (active_older),
      .request (barrier_request),
      .grant   (barrier_victim)
  );

  assign barrier_demote = (promote_count > demoting_count) && !pool_room && !halting
                        && (barrier_victim != '0);

  assign demote_valid = (demote_want != '0) || barrier_demote || force_demote;

  always_comb begin
    if (demote_want != '0) begin
      demote_warp = first_warp(demote_want);
    end else if (barrier_demote) begin
      demote_warp = warp_onehot_index(barrier_victim);
    end else begin
      demote_warp = warp_onehot_index(victim);
    end
  end

endmodule
