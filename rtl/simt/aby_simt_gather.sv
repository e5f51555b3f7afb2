// Gathers the beats of one control outcome into a whole-warp record. For a
// JALR the lanes that share the target of the lowest active lane form the
// group that jumps, and every other outcome keeps its taken lanes. The record
// leaves one cycle after the last beat, with the branch target already added.
module aby_simt_gather
  import aby_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
           aby_branch_if.simt        branch,
    output logic                     out_valid,
    output warp_t                    out_warp,
    output alu_op_e                  out_op,
    output logic              [31:0] out_pc,
    output logic              [31:0] out_target,
    output mask_t                    out_taken
);

  // Beat lanes
  lane_mask_t beat_mask;
  logic       last_beat;

  always_comb begin
    beat_mask = '0;
    for (int b = 0; b < BEATS; b++) begin
      if (32'(branch.beat) == b) begin
        beat_mask = branch.mask[b*LANES+:LANES];
      end
    end
  end

  assign last_beat = (32'(branch.beat) == BEATS - 1);

  // Lead lane of this beat
  logic        beat_has_lead;
  logic [31:0] beat_lead_target;

  always_comb begin
    beat_has_lead = 1'b0;
    beat_lead_target = '0;
    for (int lane = LANES - 1; lane >= 0; lane--) begin
      if (beat_mask[lane]) begin
        beat_has_lead = 1'b1;
        beat_lead_target = branch.target[lane];
      end
    end
  end

  // Group of the lead target
  logic              lead_valid_q;
  logic       [31:0] lead_target_q;
  logic       [31:0] lead_target;
  lane_mask_t        beat_taken;

  assign lead_target = lead_valid_q ? lead_target_q : beat_lead_target;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (branch.op == ALU_JALR) begin
        beat_taken[lane] = beat_mask[lane] && (branch.target[lane] == lead_target);
      end else begin
        beat_taken[lane] = beat_mask[lane] && branch.taken[lane];
      end
    end
  end

  // Accumulate beats
  mask_t taken_acc;
  mask_t taken_all;

  always_comb begin
    taken_all = taken_acc;
    for (int b = 0; b < BEATS; b++) begin
      if (32'(branch.beat) == b) begin
        taken_all[b*LANES+:LANES] = beat_taken;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lead_valid_q <= 1'b0;
    end else if (branch.valid) begin
      lead_valid_q <= !last_beat && (lead_valid_q || beat_has_lead);
    end
  end

  always_ff @(posedge clk) begin
    if (branch.valid) begin
      taken_acc <= last_beat ? '0 : taken_all;
      if (!lead_valid_q) begin
        lead_target_q <= beat_lead_target;
      end
    end
  end

  // Whole-warp record
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= branch.valid && last_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (branch.valid && last_beat) begin
      out_warp <= branch.warp;
      out_op <= branch.op;
      out_pc <= branch.pc;
      out_target <= (branch.op == ALU_JALR) ? lead_target : branch.pc + branch.imm;
      out_taken <= taken_all;
    end
  end

endmodule
