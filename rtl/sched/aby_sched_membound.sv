// Memory-bound work in flight: every memory instruction from its pick to its
// address check, and every instruction picked behind it. Only
// MEM_BOUND_LIMIT of them may be in flight, so that the other warps always
// find a collector.
module aby_sched_membound
  import aby_pkg::*;
#(
    parameter int unsigned MEM_BOUND_LIMIT = 3,
    parameter int unsigned MEM_COUNT_W = 2,
    parameter int unsigned BEHIND_W = 2
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  uop_t  [      WARPS-1:0]               head,
    input  logic  [      WARPS-1:0]               picked,
    input  logic  [      WARPS-1:0]               check_pending,
    input  logic  [      WARPS-1:0]               check_hit,
    input  logic                                  check_valid,
    input  warp_t                                 check_warp,
    input  logic  [      WARPS-1:0]               mem_open,
    input  logic  [      WARPS-1:0][BEHIND_W-1:0] behind,
    output logic  [MEM_COUNT_W-1:0]               mem_count,
    output logic  [MEM_COUNT_W-1:0]               mem_recent,
    output logic  [    ISSUE_W-1:0]               mem_room
);

  typedef logic [MEM_COUNT_W-1:0] mem_count_t;

  logic [ISSUE_W-1:0] mem_picked_q;

  // Room per issue lane, from flops only. The picks of the last cycle reach
  // mem_count a cycle late, so they are added here. Lane 1 leaves a place for
  // a pick of lane 0 in the same cycle, so two picks never pass the limit.
  always_comb begin
    mem_recent = '0;
    for (int s = 0; s < ISSUE_W; s++) begin
      mem_recent = mem_recent + mem_count_t'(mem_picked_q[s]);
    end
    for (int s = 0; s < ISSUE_W; s++) begin
      mem_room[s] = 32'(mem_count) + 32'(mem_recent) + s + 1 <= MEM_BOUND_LIMIT;
    end
  end

  // A check releases the instruction and the work behind it at once. A pick
  // in the cycle of its warp's check is not counted, because that check
  // releases what it would wait for. The picks are registered per lane
  // before they are added, to keep the adder off the grant.
  logic       [ISSUE_W-1:0] mem_picked;
  logic                     mem_release;
  mem_count_t               mem_released;

  // Each lane's bit is an OR reduction over the warps, because an
  // accumulating loop maps to a chain of 48 gates.
  always_comb begin
    logic [WARPS-1:0] mem_pick;
    logic [WARPS-1:0] fp_head;
    for (int w = 0; w < WARPS; w++) begin
      mem_pick[w] = picked[w] && (head[w].unit == UNIT_LSU || (check_pending[w] && !check_hit[w]));
      fp_head[w]  = head[w].unit == UNIT_FPU;
    end
    mem_picked = '0;
    if (ISSUE_W > 1) begin
      mem_picked[0] = |(mem_pick & ~fp_head);
      mem_picked[ISSUE_W-1] = |(mem_pick & fp_head);
    end else begin
      mem_picked[0] = |mem_pick;
    end
    mem_release  = check_valid && mem_open[check_warp];
    mem_released = mem_release ? mem_count_t'(behind[check_warp]) + 1'b1 : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mem_count <= '0;
      mem_picked_q <= '0;
    end else begin
      mem_count <= mem_count + mem_recent - mem_released;
      mem_picked_q <= mem_picked;
    end
  end

endmodule
