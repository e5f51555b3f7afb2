// Per-warp scoreboard with long-latency marks. A register is busy from the
// issue of its writer to that writer's completion, and it is marked
// long-latency while busy when the L1 reports a miss for its load.
module aby_sched_board
  import aby_pkg::*;
#(
    parameter int unsigned DONE_PORTS = 4
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  uop_t  [     WARPS-1:0] head,
    input  logic  [     WARPS-1:0] picked,
    input  logic  [DONE_PORTS-1:0] clear_valid,
    input  warp_t [DONE_PORTS-1:0] clear_warp,
    input  reg_t  [DONE_PORTS-1:0] clear_rd,
    input  logic                   mark_valid,
    input  warp_t                  mark_warp,
    input  reg_t                   mark_rd,
    output logic  [     WARPS-1:0] hazard,
    output logic  [     WARPS-1:0] long_wait,
    output logic  [     WARPS-1:0] any_long
);

  typedef logic [REGS-1:0] regs_t;

  regs_t [WARPS-1:0] busy;
  regs_t [WARPS-1:0] long_latency;

  function automatic regs_t one_hot(reg_t register, logic enable);
    return (regs_t'(1) << register) & {REGS{enable}};
  endfunction

  // Set at issue from the picked warp's own head, so that the pick gates the
  // decoded destination last. Clear at completion.
  regs_t [WARPS-1:0] set_bits;
  regs_t [WARPS-1:0] clear_bits;
  regs_t [WARPS-1:0] mark_bits;

  // Registers named by each head
  regs_t [WARPS-1:0] uses;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      uses[w] = one_hot(head[w].rs1, head[w].rs1_en || (head[w].dead && head[w].dead_en[0])) |
          one_hot(head[w].rs2, head[w].rs2_en || (head[w].dead && head[w].dead_en[1])) |
          one_hot(head[w].rs3, head[w].rs3_en || (head[w].dead && head[w].dead_en[2])) |
          one_hot(head[w].rd, head[w].rd_en);
      hazard[w] = |(uses[w] & busy[w]);
      long_wait[w] = |(uses[w] & busy[w] & long_latency[w]);
      any_long[w] = |(busy[w] & long_latency[w]);
    end
  end

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      set_bits[w]   = one_hot(head[w].rd, head[w].rd_en) & {REGS{picked[w]}};
      clear_bits[w] = '0;
      for (int p = 0; p < DONE_PORTS; p++) begin
        clear_bits[w] |= one_hot(clear_rd[p], clear_valid[p] && clear_warp[p] == warp_t'(w));
      end
      mark_bits[w] = one_hot(mark_rd, mark_valid && mark_warp == warp_t'(w));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= '0;
      long_latency <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        busy[w] <= (busy[w] & ~clear_bits[w]) | set_bits[w];
        long_latency[w] <= (long_latency[w] | (mark_bits[w] & busy[w])) & ~clear_bits[w]
                         & ~set_bits[w];
      end
    end
  end

endmodule
