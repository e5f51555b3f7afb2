// Per-warp issue blocks and in-flight counts of the scheduler. Picks,
// completions, address checks and resolves update them, and the counts give
// the short-latency work that a demotion must wait for.
module aby_sched_track
  import aby_pkg::*;
#(
    parameter int unsigned COUNT_W = 7,
    parameter int unsigned WAIT_W = 7,
    parameter int unsigned BEHIND_W = 2,
    parameter int unsigned DONE_PORTS = 4,
    parameter int unsigned DONE_LSU = 3,
    parameter int unsigned STARVE_CYCLES = 64
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  uop_t                  [WARPS-1:0]               head,
    input  logic                  [WARPS-1:0]               picked,
    input  logic                  [WARPS-1:0]               launch_hit,
    input  logic                  [WARPS-1:0]               is_active,
    input  logic                  [WARPS-1:0]               promotable,
    input  logic                                            illegal_valid,
    input  warp_t                                           illegal_warp,
    input  logic                                            resolve_valid,
    input  warp_t                                           resolve_warp,
           aby_done_if.sched                                done,
           aby_lsu_sched_if.sched                           lsu,
    output logic                  [WARPS-1:0]               check_hit,
    output logic                  [WARPS-1:0][ COUNT_W-1:0] inflight,
    output logic                  [WARPS-1:0][ COUNT_W-1:0] lsu_inflight,
    output logic                  [WARPS-1:0][ COUNT_W-1:0] long_inflight,
    output logic                  [WARPS-1:0]               short_idle,
    output logic                  [WARPS-1:0]               ctrl_pending,
    output logic                  [WARPS-1:0]               check_pending,
    output logic                  [WARPS-1:0]               csr_pending,
    output logic                  [WARPS-1:0]               fence_pending,
    output logic                  [WARPS-1:0]               stopped,
    output logic                  [WARPS-1:0][BEHIND_W-1:0] behind,
    output logic                  [WARPS-1:0]               mem_open,
    output seq_t                  [WARPS-1:0]               seq,
    output logic                  [WARPS-1:0][  WAIT_W-1:0] since_issue,
    output logic                  [WARPS-1:0][  WAIT_W-1:0] ready_wait,
    output logic                  [WARPS-1:0][  WAIT_W-1:0] resident,
    output logic                  [WARPS-1:0]               promotable_q
);

  localparam int unsigned DONE_SUM_W = $clog2(DONE_PORTS + 1);

  typedef logic [COUNT_W-1:0] count_t;

  logic [WARPS-1:0]                 lsu_done_q;

  // Per-warp issue and completion events
  logic [WARPS-1:0]                 issue_lsu;
  logic [WARPS-1:0]                 issue_ctrl;
  logic [WARPS-1:0]                 issue_mem;
  logic [WARPS-1:0]                 issue_csr;
  logic [WARPS-1:0]                 issue_fence;
  logic [WARPS-1:0][DONE_SUM_W-1:0] done_count;
  logic [WARPS-1:0]                 done_lsu;
  logic [WARPS-1:0]                 resolve_hit;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      issue_lsu[w]   = picked[w] && head[w].unit == UNIT_LSU;
      issue_ctrl[w]  = picked[w] && head[w].is_ctrl;
      issue_fence[w] = issue_lsu[w] && head[w].op == 6'(LSU_FENCE);
      issue_mem[w]   = picked[w] && head[w].is_mem && !issue_fence[w];
      issue_csr[w]   = picked[w] && head[w].is_csr;
      done_count[w]  = '0;
      for (int p = 0; p < DONE_PORTS; p++) begin
        if (done.valid[p] && done.warp[p] == warp_t'(w)) begin
          done_count[w] = done_count[w] + 1'b1;
        end
      end
      done_lsu[w] = done.valid[DONE_LSU] && done.warp[DONE_LSU] == warp_t'(w);
      check_hit[w] = lsu.check_valid && lsu.check_warp == warp_t'(w);
      resolve_hit[w] = resolve_valid && resolve_warp == warp_t'(w);
      short_idle[w] = count_t'(inflight[w] + count_t'(lsu_done_q[w])) == long_inflight[w];
    end
  end

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    logic check_long_hit;
    logic done_long_hit;
    logic stop_hit;

    assign check_long_hit = check_hit[w] && lsu.check_long;
    assign done_long_hit = lsu.done_long && lsu.done_long_warp == warp_t'(w);
    assign stop_hit = (check_hit[w] && lsu.check_fault)
                    || (illegal_valid && illegal_warp == warp_t'(w));

    // In-flight counts. A memory instruction that writes no register through
    // write-back (global load, atomic, fence, store, fault) moves to the long
    // count at its address check and leaves it on the load-store unit's long
    // report, so the rest is the work that can still touch the warp's RFC
    // slot. The report comes from a flop and can trail done by a cycle, so
    // last cycle's load-store completion is added back into the short count
    // (short_idle above) to keep it from running low.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        inflight[w] <= '0;
        lsu_inflight[w] <= '0;
        long_inflight[w] <= '0;
        lsu_done_q[w] <= 1'b0;
      end else begin
        lsu_done_q[w] <= done_lsu[w];
        inflight[w] <= inflight[w] + count_t'(picked[w]) - count_t'(done_count[w]);
        lsu_inflight[w] <= lsu_inflight[w] + count_t'(issue_lsu[w]) - count_t'(done_lsu[w]);
        long_inflight[w] <= long_inflight[w] + count_t'(check_long_hit) - count_t'(done_long_hit);
      end
    end

    // Issue blocks
    always_ff @(posedge clk) begin
      if (!rst_n || launch_hit[w]) begin
        ctrl_pending[w] <= 1'b0;
        check_pending[w] <= 1'b0;
        csr_pending[w] <= 1'b0;
        fence_pending[w] <= 1'b0;
        stopped[w] <= 1'b0;
        behind[w] <= '0;
        mem_open[w] <= 1'b0;
        seq[w] <= '0;
      end else begin
        if (issue_ctrl[w]) begin
          ctrl_pending[w] <= 1'b1;
        end else if (resolve_hit[w]) begin
          ctrl_pending[w] <= 1'b0;
        end

        if (issue_mem[w]) begin
          check_pending[w] <= 1'b1;
        end else if (check_hit[w]) begin
          check_pending[w] <= 1'b0;
        end

        if (check_hit[w]) begin
          behind[w] <= '0;
        end else if (picked[w] && check_pending[w]) begin
          behind[w] <= behind[w] + 1'b1;
        end

        if (issue_lsu[w]) begin
          mem_open[w] <= 1'b1;
        end else if (check_hit[w]) begin
          mem_open[w] <= 1'b0;
        end

        if (issue_csr[w]) begin
          csr_pending[w] <= 1'b1;
        end else if (inflight[w] == '0) begin
          csr_pending[w] <= 1'b0;
        end

        if (issue_fence[w]) begin
          fence_pending[w] <= 1'b1;
        end else if (lsu_inflight[w] == '0) begin
          fence_pending[w] <= 1'b0;
        end

        if (stop_hit) begin
          stopped[w] <= 1'b1;
        end

        if (picked[w]) begin
          seq[w] <= seq[w] + 1'b1;
        end
      end
    end

    // Wait counters
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_issue[w]  <= '0;
        ready_wait[w]   <= '0;
        resident[w]     <= '0;
        promotable_q[w] <= 1'b0;
      end else begin
        promotable_q[w] <= promotable[w];

        if (picked[w] || !is_active[w]) begin
          since_issue[w] <= '0;
        end else if (32'(since_issue[w]) < STARVE_CYCLES) begin
          since_issue[w] <= since_issue[w] + 1'b1;
        end

        if (!promotable[w]) begin
          ready_wait[w] <= '0;
        end else if (32'(ready_wait[w]) < STARVE_CYCLES) begin
          ready_wait[w] <= ready_wait[w] + 1'b1;
        end

        if (!is_active[w]) begin
          resident[w] <= '0;
        end else if (32'(resident[w]) < STARVE_CYCLES) begin
          resident[w] <= resident[w] + 1'b1;
        end
      end
    end
  end

endmodule
