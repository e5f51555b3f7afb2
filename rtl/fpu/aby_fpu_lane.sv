// One FP lane: the FMA path and the misc path, each with its own clock gate
// per stage so that a stage only toggles for an active thread on its path.
// Both paths and the SFU end in one output register, which drives write-back,
// and a result that leaves stage 3 while write-back is held waits in the skid
// register.
module aby_fpu_lane
  import aby_pkg::*;
(
    input  logic          clk,
    input  logic    [2:0] fma_enable,
    input  logic    [2:0] misc_enable,
    input  fpu_op_e       op,
    input  logic    [2:0] rm,
    input  word_t         a,
    input  word_t         b,
    input  word_t         c,
    input  logic          stage3_fma,
    input  logic          out_enable,
    input  logic          skid_enable,
    input  logic          from_skid,
    input  logic          from_sfu,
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
  logic              skid_clk;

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

  // Output and skid registers
  word_t       leaving_result;
  logic  [4:0] leaving_flags;
  word_t       skid_result;
  logic  [4:0] skid_flags;

  assign leaving_result = stage3_fma ? fma_result : misc_stage3_result;
  assign leaving_flags  = stage3_fma ? fma_flags : misc_stage3_flags;

  aby_clock_gate u_out_gate (
      .clk    (clk),
      .en     (out_enable),
      .test_en(1'b0),
      .gclk   (out_clk)
  );

  aby_clock_gate u_skid_gate (
      .clk    (clk),
      .en     (skid_enable),
      .test_en(1'b0),
      .gclk   (skid_clk)
  );

  always_ff @(posedge out_clk) begin
    if (from_sfu) begin
      result <= sfu_result;
      flags  <= sfu_flags;
    end else if (from_skid) begin
      result <= skid_result;
      flags  <= skid_flags;
    end else begin
      result <= leaving_result;
      flags  <= leaving_flags;
    end
  end

  always_ff @(posedge skid_clk) begin
    skid_result <= leaving_result;
    skid_flags  <= leaving_flags;
  end

endmodule
