// Barrier counters, one set per CTA slot
module aby_simt_barrier
  import aby_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic [5:0] warps_per_cta,
    input  logic       launch_valid,
    input  cta_t       launch_cta,
    input  logic       arrive_valid,
    input  cta_t       arrive_cta,
    input  logic       end_valid,
    input  cta_t       end_cta,
    input  logic       kill_valid,
    input  cta_t       kill_cta,
    output logic       release_valid,
    output cta_t       release_cta
);

  localparam int unsigned COUNT_W = 6;

  typedef logic [COUNT_W-1:0] count_t;

  logic [CTAS-1:0] started;
  count_t [CTAS-1:0] live_warps;
  count_t [CTAS-1:0] arrived;

  // Release check
  count_t arrive_count;
  count_t end_live;

  assign arrive_count = arrived[arrive_cta] + 1'b1;
  assign end_live = live_warps[end_cta] - 1'b1;

  always_comb begin
    release_valid = 1'b0;
    release_cta   = arrive_cta;
    if (arrive_valid && !(kill_valid && kill_cta == arrive_cta)) begin
      release_valid = (arrive_count == live_warps[arrive_cta]);
    end else if (end_valid && !(kill_valid && kill_cta == end_cta)) begin
      release_valid = (arrived[end_cta] != '0) && (arrived[end_cta] == end_live);
      release_cta   = end_cta;
    end
  end

  // Counter update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
      live_warps <= '0;
      arrived <= '0;
    end else begin
      // The live count starts at the full CTA so that an early arrival cannot
      // release before its last warp has been launched.
      if (launch_valid && !started[launch_cta]) begin
        started[launch_cta] <= 1'b1;
        live_warps[launch_cta] <= warps_per_cta;
      end

      if (arrive_valid) begin
        arrived[arrive_cta] <= arrive_count;
      end

      if (end_valid) begin
        live_warps[end_cta] <= end_live;
        if (end_live == '0) begin
          started[end_cta] <= 1'b0;
        end
      end

      if (release_valid) begin
        arrived[release_cta] <= '0;
      end

      if (kill_valid) begin
        started[kill_cta] <= 1'b0;
        live_warps[kill_cta] <= '0;
        arrived[kill_cta] <= '0;
      end
    end
  end

endmodule
