// One FP lane: the FMA path and the misc path, each with its own clock gate
// per stage so that a stage only toggles for an active thread on its path.
// Both paths and the SFU end in one output register, which drives write-back.
module aby_fpu_lane
  import aby_pkg::*;
(
    input  logic          clk,
    input  logic    [3:0] fma_enable,
    input  logic    [3:0] misc_enable,
    input  fpu_op_e       op,
    input  logic    [2:0] rm,
    input  word_t         a,
    input  word_t         b,
    input  word_t         c,
    input  logic          sfu_enable,
    input  word_t         sfu_result,
    input  logic    [4:0] sfu_flags,
    output word_t         result,
    output logic    [4:0] flags
);

  localparam int unsigned STAGES = 4;

  // Clock gates
  logic [STAGES-2:0] fma_clk;
  logic [STAGES-2:0] misc_clk;
  logic              out_clk;

  for (genvar stage = 0; stage < STAGES - 1; stage++) begin : g_gate
    aby_clock_gate u_fma_gate (
        .clk    (clk),
        .en     (fma_enable[stage]),
        .test_en(1'b0),
        .gclk   (fma_clk[stage])
    );

    aby_clock_gate u_misc_gate (
        .clk    (clk),
        .en     (misc_enable[stage]),
        .test_en(1'b0),
        .gclk   (misc_clk[stage])
    );
  end

  // FMA path
  word_t       fma_result;
  logic  [4:0] fma_flags;

  aby_fpu_fma u_fma (
      .stage_clk(fma_clk),
      .op       (op),
      .rm       (rm),
      .a        (a),
      .b        (b),
      .c        (c),
      .result   (fma_result),
      .flags    (fma_flags)
  );

  // Misc path, padded to four stages
  word_t       misc_result;
  logic  [4:0] misc_flags;
  word_t       misc_stage3_result;
  logic  [4:0] misc_stage3_flags;

  aby_fpu_misc u_misc (
      .stage_clk(misc_clk[1:0]),
      .op       (op),
      .rm       (rm),
      .a        (a),
      .b        (b),
      .result   (misc_result),
      .flags    (misc_flags)
  );

  always_ff @(posedge misc_clk[2]) begin
    misc_stage3_result <= misc_result;
    misc_stage3_flags  <= misc_flags;
  end

  // Output register
  aby_clock_gate u_out_gate (
      .clk    (clk),
      .en     (fma_enable[STAGES-1] || misc_enable[STAGES-1] || sfu_enable),
      .test_en(1'b0),
      .gclk   (out_clk)
  );

  always_ff @(posedge out_clk) begin
    if (sfu_enable) begin
      result <= sfu_result;
      flags  <= sfu_flags;
    end else if (fma_enable[STAGES-1]) begin
      result <= fma_result;
      flags  <= fma_flags;
    end else begin
      result <= misc_stage3_result;
      flags  <= misc_stage3_flags;
    end
  end

endmodule
