// Register coherence over the whole register path, bound into aby_sm: every
// dispatched operand lane equals the thread's latest write of that register
module aby_mrf_coherence_checker
  import aby_pkg::*;
#(
    parameter int unsigned UNITS = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic       [WARPS-1:0]               warp_killed,
    input logic                                 launch_valid,
    input warp_t                                launch_warp,
    input logic       [UNITS-1:0]               wb_fire,
    input logic       [UNITS-1:0]               wb_wr_en,
    input warp_t      [UNITS-1:0]               wb_warp,
    input reg_t       [UNITS-1:0]               wb_rd,
    input beat_t      [UNITS-1:0]               wb_beat,
    input mask_t      [UNITS-1:0]               wb_mask,
    input lane_data_t [UNITS-1:0]               wb_data,
    input logic       [      1:0]               direct_fire,
    input warp_t      [      1:0]               direct_warp,
    input reg_t       [      1:0]               direct_rd,
    input beat_t      [      1:0]               direct_beat,
    input lane_mask_t [      1:0]               direct_mask,
    input lane_data_t [      1:0]               direct_data,
    input logic       [UNITS-1:0]               exec_fire,
    input issue_t     [UNITS-1:0]               exec_inst,
    input beat_t      [UNITS-1:0]               exec_beat,
    input lane_data_t [UNITS-1:0][         2:0] exec_operand
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned THREAD_W = $clog2(THREADS);

  typedef logic [THREAD_W-1:0] thread_t;

  reg_t [UNITS-1:0][SOURCES-1:0] src_reg;
  logic [UNITS-1:0][SOURCES-1:0] src_en;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      src_reg[u] = {exec_inst[u].uop.rs3, exec_inst[u].uop.rs2, exec_inst[u].uop.rs1};
      src_en[u] = {exec_inst[u].uop.rs3_en, exec_inst[u].uop.rs2_en, exec_inst[u].uop.rs1_en};
    end
  end

  // Latest value of every thread of every warp register, and whether a DEAD
  // hint has left it undefined
  logic [31:0] shadow[WARPS][REGS][THREADS];
  logic live[WARPS][REGS][THREADS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WARPS; w++) begin
        for (int r = 0; r < REGS; r++) begin
          for (int t = 0; t < THREADS; t++) begin
            shadow[w][r][t] <= '0;
            live[w][r][t] <= 1'b1;
          end
        end
      end
    end else begin
      // Launch clears every register but the hidden one
      if (launch_valid) begin
        for (int r = 0; r < REGS; r++) begin
          if (r != HIDDEN_REG) begin
            for (int t = 0; t < THREADS; t++) begin
              shadow[launch_warp][r][t] <= '0;
              live[launch_warp][r][t] <= 1'b1;
            end
          end
        end
      end

      // DEAD hints take effect in dispatch order
      for (int u = 0; u < UNITS; u++) begin
        if (exec_fire[u] && exec_inst[u].uop.dead) begin
          for (int j = 0; j < SOURCES; j++) begin
            if (exec_inst[u].uop.dead_en[j]) begin
              for (int l = 0; l < LANES; l++) begin
                thread_t t;
                t = thread_t'(int'(exec_beat[u]) * LANES + l);
                if (exec_inst[u].mask[t]) begin
                  live[exec_inst[u].warp][src_reg[u][j]][t] <= 1'b0;
                end
              end
            end
          end
        end
      end

      // Results through the RFC, then load and control writes to the queue
      for (int u = 0; u < UNITS; u++) begin
        if (wb_fire[u] && wb_wr_en[u] && !warp_killed[wb_warp[u]]) begin
          for (int l = 0; l < LANES; l++) begin
            thread_t t;
            t = thread_t'(int'(wb_beat[u]) * LANES + l);
            if (wb_mask[u][t]) begin
              shadow[wb_warp[u]][wb_rd[u]][t] <= wb_data[u][l];
              live[wb_warp[u]][wb_rd[u]][t] <= 1'b1;
            end
          end
        end
      end
      for (int k = 0; k < 2; k++) begin
        if (direct_fire[k]) begin
          for (int l = 0; l < LANES; l++) begin
            thread_t t;
            t = thread_t'(int'(direct_beat[k]) * LANES + l);
            if (direct_mask[k][l]) begin
              shadow[direct_warp[k]][direct_rd[k]][t] <= direct_data[k][l];
              live[direct_warp[k]][direct_rd[k]][t] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Every live lane of every enabled source at dispatch
  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    for (genvar j = 0; j < SOURCES; j++) begin : g_source
      for (genvar l = 0; l < LANES; l++) begin : g_lane
        logic check;
        logic [31:0] expected;
        thread_t thread;

        always_comb begin
          thread = thread_t'(int'(exec_beat[u]) * LANES + l);
          check = exec_fire[u] && src_en[u][j] && exec_inst[u].mask[thread]
                && !warp_killed[exec_inst[u].warp]
                && live[exec_inst[u].warp][src_reg[u][j]][thread];
          expected = shadow[exec_inst[u].warp][src_reg[u][j]][thread];
        end

        assert property (@(posedge clk) disable iff (!rst_n) !check || exec_operand[u][j][l] == expected)
        else $error("aby_mrf: warp %0d x%0d thread %0d read %08x, latest write %08x",
                    exec_inst[u].warp, src_reg[u][j], thread,
                    exec_operand[u][j][l], expected);
      end
    end
  end

endmodule

`ifndef SYNTHESIS
bind aby_sm aby_mrf_coherence_checker u_coherence_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .warp_killed (ctx.warp_killed),
    .launch_valid(launch.valid),
    .launch_warp (launch.warp),
    .wb_fire     ({wb_lsu.valid && wb_lsu.ready, wb_div.valid && wb_div.ready,
                   wb_fpu.valid && wb_fpu.ready, wb_alu.valid && wb_alu.ready}),
    .wb_wr_en    ({wb_lsu.wr_en, wb_div.wr_en, wb_fpu.wr_en, wb_alu.wr_en}),
    .wb_warp     ({wb_lsu.warp, wb_div.warp, wb_fpu.warp, wb_alu.warp}),
    .wb_rd       ({wb_lsu.rd, wb_div.rd, wb_fpu.rd, wb_alu.rd}),
    .wb_beat     ({wb_lsu.beat, wb_div.beat, wb_fpu.beat, wb_alu.beat}),
    .wb_mask     ({wb_lsu.mask, wb_div.mask, wb_fpu.mask, wb_alu.mask}),
    .wb_data     ({wb_lsu.data, wb_div.data, wb_fpu.data, wb_alu.data}),
    .direct_fire ({mrfwr_ctrl.valid && mrfwr_ctrl.ready, mrfwr_lsu.valid && mrfwr_lsu.ready}),
    .direct_warp ({mrfwr_ctrl.warp, mrfwr_lsu.warp}),
    .direct_rd   ({mrfwr_ctrl.rd, mrfwr_lsu.rd}),
    .direct_beat ({mrfwr_ctrl.beat, mrfwr_lsu.beat}),
    .direct_mask ({mrfwr_ctrl.mask, mrfwr_lsu.mask}),
    .direct_data ({mrfwr_ctrl.data, mrfwr_lsu.data}),
    .exec_fire   ({exec_lsu.valid && exec_lsu.ready, exec_div.valid && exec_div.ready,
                   exec_fpu.valid && exec_fpu.ready, exec_alu.valid && exec_alu.ready}),
    .exec_inst   ({exec_lsu.inst, exec_div.inst, exec_fpu.inst, exec_alu.inst}),
    .exec_beat   ({exec_lsu.beat, exec_div.beat, exec_fpu.beat, exec_alu.beat}),
    .exec_operand({{exec_lsu.c, exec_lsu.b, exec_lsu.a}, {exec_div.c, exec_div.b, exec_div.a},
                   {exec_fpu.c, exec_fpu.b, exec_fpu.a}, {exec_alu.c, exec_alu.b, exec_alu.a}})
);
`endif
