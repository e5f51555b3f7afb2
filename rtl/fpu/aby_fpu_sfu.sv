// Special-function unit. Beats of LANES operands queue in a two-entry buffer
// and are fed to the SFU_LANES pipelined lanes in LANES / SFU_LANES passes, one
// pass a cycle, so the next beat starts the cycle after the last pass of the
// one before. Results are gathered per beat into a two-entry buffer and held
// with done until take. The lanes stall only when both result entries wait.
module aby_fpu_sfu
  import aby_pkg::*;
#(
    parameter int unsigned MAX_BEATS = 4
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              start,
    output logic              ready,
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
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned HELD_W = $clog2(MAX_BEATS + 1);

  typedef logic [PASS_W-1:0] pass_t;

  // Beats held from start to take
  logic [HELD_W-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      held <= held + HELD_W'(start) - HELD_W'(take);
    end
  end

  // Operand buffer
  logic [ENTRIES-1:0] in_valid;
  logic in_write;
  logic in_read;
  logic [ENTRIES-1:0][1:0] in_func;
  lane_mask_t [ENTRIES-1:0] in_lanes;
  lane_data_t [ENTRIES-1:0] in_operands;
  logic issue;
  logic issue_last;
  pass_t issue_pass;
  logic advance;

  assign ready = rst_n && !in_valid[in_write] && (held < HELD_W'(MAX_BEATS));
  assign issue = in_valid[in_read] && advance;
  assign issue_last = 32'(issue_pass) == PASSES - 1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= '0;
      in_write <= 1'b0;
      in_read <= 1'b0;
      issue_pass <= '0;
    end else begin
      if (start) begin
        in_valid[in_write] <= 1'b1;
        in_write <= !in_write;
      end
      if (issue) begin
        issue_pass <= issue_last ? '0 : issue_pass + pass_t'(1);
        if (issue_last) begin
          in_valid[in_read] <= 1'b0;
          in_read <= !in_read;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      in_func[in_write] <= func;
      in_lanes[in_write] <= lanes;
      in_operands[in_write] <= operands;
    end
  end

  // Pass tracking
  logic [DEPTH-1:0] stage_valid;
  logic [DEPTH-1:0] stage_last;
  pass_t [DEPTH-1:0] stage_pass;
  logic [DEPTH-1:0][SFU_LANES-1:0] stage_lanes;
  logic [SFU_LANES-1:0] issue_lanes;

  assign issue_lanes = in_lanes[in_read][32'(issue_pass)*SFU_LANES+:SFU_LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else if (advance) begin
      stage_valid <= {stage_valid[DEPTH-2:0], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      stage_last  <= {stage_last[DEPTH-2:0], issue_last};
      stage_pass  <= {stage_pass[DEPTH-2:0], issue_pass};
      stage_lanes <= {stage_lanes[DEPTH-2:0], issue_lanes};
    end
  end

  // Lanes
  logic [SFU_LANES-1:0][31:0] lane_result;
  logic [SFU_LANES-1:0][ 4:0] lane_flags;

  for (genvar lane = 0; lane < SFU_LANES; lane++) begin : g_lane
    logic [DEPTH-1:0] active;
    logic [DEPTH-1:0] stage_clk;

    always_comb begin
      active[0] = issue && issue_lanes[lane];
      for (int stage = 1; stage < DEPTH; stage++) begin
        active[stage] = advance && stage_valid[stage-1] && stage_lanes[stage-1][lane];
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
        .func     (in_func[in_read]),
        .x        (in_operands[in_read][32'(issue_pass)*SFU_LANES+lane]),
        .result   (lane_result[lane]),
        .flags    (lane_flags[lane])
    );
  end

  // Result buffer. The last stage waits while the entry it fills is still
  // full, and the whole pipeline waits with it.
  logic [ENTRIES-1:0] out_full;
  logic out_write;
  logic out_read;
  lane_data_t [ENTRIES-1:0] out_results;
  lane_flags_t [ENTRIES-1:0] out_flags;
  logic leave;

  assign advance = !(stage_valid[DEPTH-1] && out_full[out_write]);
  assign leave   = stage_valid[DEPTH-1] && !out_full[out_write];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_full  <= '0;
      out_write <= 1'b0;
      out_read  <= 1'b0;
    end else begin
      if (take) begin
        out_full[out_read] <= 1'b0;
        out_read <= !out_read;
      end
      if (leave && stage_last[DEPTH-1]) begin
        out_full[out_write] <= 1'b1;
        out_write <= !out_write;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (leave && 32'(stage_pass[DEPTH-1]) == lane / SFU_LANES) begin
        out_results[out_write][lane] <= lane_result[lane%SFU_LANES];
        out_flags[out_write][lane]   <= lane_flags[lane%SFU_LANES];
      end
    end
  end

  assign done = out_full[out_read];
  assign results = out_results[out_read];
  assign flags = out_flags[out_read];

endmodule
