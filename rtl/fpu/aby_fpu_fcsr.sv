// Per-thread fcsr of every warp slot: frm and fflags, cleared when the warp
// is launched. Flags from the FP write-back and from the divider are ORed in
// for their lanes, and an fcsr access replaces the fields it writes.
module aby_fpu_fcsr
  import aby_pkg::*;
(
    input  logic                           clk,
    input  logic                           launch_valid,
    input  warp_t                          launch_warp,
    input  warp_t                          read_warp,
    input  beat_t                          read_beat,
    output logic        [  LANES-1:0][2:0] read_frm,
    output lane_flags_t                    read_flags,
    input  warp_t                          div_warp,
    output logic        [THREADS-1:0][2:0] div_frm,
    input  logic                           write_valid,
    input  warp_t                          write_warp,
    input  beat_t                          write_beat,
    input  lane_mask_t                     write_mask,
    input  logic                           write_frm_en,
    input  logic                           write_flags_en,
    input  logic        [  LANES-1:0][2:0] write_frm,
    input  lane_flags_t                    write_flags,
    input  logic                           fpu_flags_valid,
    input  warp_t                          fpu_flags_warp,
    input  beat_t                          fpu_flags_beat,
    input  lane_mask_t                     fpu_flags_mask,
    input  lane_flags_t                    fpu_flags,
    input  logic                           div_flags_valid,
    input  warp_t                          div_flags_warp,
    input  beat_t                          div_flags_beat,
    input  lane_mask_t                     div_flags_mask,
    input  lane_flags_t                    div_flags
);

  logic [WARPS-1:0][THREADS-1:0][2:0] frm;
  logic [WARPS-1:0][THREADS-1:0][4:0] fflags;

  // Reads
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      read_frm[lane]   = frm[read_warp][32'(read_beat)*LANES+lane];
      read_flags[lane] = fflags[read_warp][32'(read_beat)*LANES+lane];
    end
  end

  // The divider's modes leave from a register, a cycle after its warp
  always_ff @(posedge clk) begin
    div_frm <= frm[div_warp];
  end

  // Update words, placed at their beat's threads
  logic [THREADS-1:0][2:0] frm_keep;
  logic [THREADS-1:0][2:0] frm_set;
  logic [THREADS-1:0][4:0] flags_keep;
  logic [THREADS-1:0][4:0] flags_set;
  logic [THREADS-1:0][4:0] fpu_set;
  logic [THREADS-1:0][4:0] div_set;

  always_comb begin
    for (int thread = 0; thread < THREADS; thread++) begin
      int   lane;
      logic write_hit;
      lane = thread % LANES;
      write_hit = 32'(write_beat) == thread / LANES && write_mask[lane];
      frm_keep[thread] = (write_hit && write_frm_en) ? 3'd0 : 3'b111;
      frm_set[thread] = (write_hit && write_frm_en) ? write_frm[lane] : 3'd0;
      flags_keep[thread] = (write_hit && write_flags_en) ? 5'd0 : 5'b11111;
      flags_set[thread] = (write_hit && write_flags_en) ? write_flags[lane] : 5'd0;
      fpu_set[thread] = (32'(fpu_flags_beat) == thread / LANES && fpu_flags_mask[lane]) ?
          fpu_flags[lane] : 5'd0;
      div_set[thread] = (32'(div_flags_beat) == thread / LANES && div_flags_mask[lane]) ?
          div_flags[lane] : 5'd0;
    end
  end

  // Launch clears the slot, an fcsr write replaces its field, and flags
  // from both sources are ORed on top in the same cycle
  always_ff @(posedge clk) begin
    for (int warp = 0; warp < WARPS; warp++) begin
      logic write_hit;
      logic fpu_hit;
      logic div_hit;
      write_hit = write_valid && write_warp == warp_t'(warp);
      fpu_hit   = fpu_flags_valid && fpu_flags_warp == warp_t'(warp);
      div_hit   = div_flags_valid && div_flags_warp == warp_t'(warp);
      if (launch_valid && launch_warp == warp_t'(warp)) begin
        frm[warp] <= '0;
        fflags[warp] <= '0;
      end else begin
        if (write_hit) begin
          frm[warp] <= (frm[warp] & frm_keep) | frm_set;
        end
        if (write_hit || fpu_hit || div_hit) begin
          fflags[warp] <= (fflags[warp] & (write_hit ? flags_keep : '1)) |
              (write_hit ? flags_set : '0) | (fpu_hit ? fpu_set : '0) | (div_hit ? div_set : '0);
        end
      end
    end
  end

endmodule
