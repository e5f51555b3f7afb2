// Special-function unit. A beat of LANES operands is buffered on start and
// fed to the SFU_LANES pipelined lanes in LANES / SFU_LANES passes, one pass
// a cycle. Results are collected per lane and held with done until take.
module aby_fpu_sfu
  import aby_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    input  logic        [1:0] func,
    input  lane_mask_t        lanes,
    input  lane_data_t        operands,
    input  logic              take,
    output logic              done,
    output lane_data_t        results,
    output lane_flags_t       flags
);

  localparam int unsigned DEPTH = 7;
  localparam int unsigned PASSES = LANES / SFU_LANES;
  localparam int unsigned PASS_W = (PASSES > 1) ? $clog2(PASSES) : 1;

  typedef logic [PASS_W-1:0] pass_t;

  // Operand buffer
  logic [1:0] func_q;
  lane_mask_t lanes_q;
  lane_data_t operands_q;

  always_ff @(posedge clk) begin
    if (start) begin
      func_q <= func;
      lanes_q <= lanes;
      operands_q <= operands;
    end
  end

  // Pass issue and tracking
  logic issuing;
  pass_t issue_pass;
  logic [DEPTH-1:0] stage_valid;
  pass_t [DEPTH-1:0] stage_pass;
  logic last_pass;

  assign last_pass = 32'(issue_pass) == PASSES - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      issue_pass <= '0;
      stage_valid <= '0;
    end else begin
      if (start) begin
        issuing <= 1'b1;
        issue_pass <= '0;
      end else if (issuing) begin
        issuing <= !last_pass;
        issue_pass <= issue_pass + pass_t'(1);
      end
      stage_valid <= {stage_valid[DEPTH-2:0], issuing};
    end
  end

  always_ff @(posedge clk) begin
    stage_pass <= {stage_pass[DEPTH-2:0], issue_pass};
  end

  // Lanes
  logic [SFU_LANES-1:0][31:0] lane_result;
  logic [SFU_LANES-1:0][ 4:0] lane_flags;

  for (genvar lane = 0; lane < SFU_LANES; lane++) begin : g_lane
    logic [DEPTH-1:0] active;
    logic [DEPTH-1:0] stage_clk;

    always_comb begin
      active[0] = issuing && lanes_q[32'(issue_pass)*SFU_LANES+lane];
      for (int stage = 1; stage < DEPTH; stage++) begin
        active[stage] = stage_valid[stage-1] && lanes_q[32'(stage_pass[stage-1])*SFU_LANES+lane];
      end
    end

    for (genvar stage = 0; stage < DEPTH; stage++) begin : g_gate
      aby_clock_gate u_gate (
          .clk    (clk),
          .en     (active[stage]),
          .test_en(1'b0),
          .gclk   (stage_clk[stage])
      );
    end

    aby_fpu_sfu_lane #(
        .DEPTH(DEPTH)
    ) u_lane (
        .stage_clk(stage_clk),
        .func     (func_q),
        .x        (operands_q[32'(issue_pass)*SFU_LANES+lane]),
        .result   (lane_result[lane]),
        .flags    (lane_flags[lane])
    );
  end

  // Result collection
  logic finish;

  assign finish = stage_valid[DEPTH-1] && 32'(stage_pass[DEPTH-1]) == PASSES - 1;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (stage_valid[DEPTH-1] && 32'(stage_pass[DEPTH-1]) == lane / SFU_LANES) begin
        results[lane] <= lane_result[lane%SFU_LANES];
        flags[lane]   <= lane_flags[lane%SFU_LANES];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done <= 1'b0;
    end else if (finish) begin
      done <= 1'b1;
    end else if (take) begin
      done <= 1'b0;
    end
  end

endmodule
