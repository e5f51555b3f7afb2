// Integer and FP divider. The beats of one warp instruction are collected into
// an operand buffer, then DIV_LANES lanes work through the warp one pass at a
// time, skipping passes with no active thread, and each pass writes its
// results back over the dividends. The finished warp goes out on write-back
// in beat order from output registers, and the FP flags of each beat follow
// to the fcsr owner a cycle after it is taken. The unit takes no new beat
// until the last one has gone out.
module aby_div
  import aby_pkg::*;
(
    input logic clk,
    input logic rst_n,
    aby_exec_if.unit exec,
    aby_wb_if.unit wb,
    aby_fcsr_if.user fcsr
);

  localparam int unsigned PASSES = THREADS / DIV_LANES;
  localparam int unsigned PASS_W = $clog2(PASSES);
  localparam int unsigned DIV_LANE_W = $clog2(DIV_LANES);
  localparam int unsigned STEP_W = 6;
  localparam logic [STEP_W-1:0] INT_STEPS = STEP_W'(32);
  localparam logic [STEP_W-1:0] FP_STEPS = STEP_W'(25);

  typedef enum logic [2:0] {
    STATE_COLLECT,
    STATE_ROUNDING,
    STATE_PREPARE,
    STATE_STEP,
    STATE_FINISH,
    STATE_WRITE,
    STATE_LOAD,
    STATE_SEND
  } state_e;

  state_e               state;
  logic    [PASS_W-1:0] pass;
  logic    [STEP_W-1:0] steps_left;
  beat_t                send_beat;
  logic    [      31:0] pc;
  div_op_e              op;
  logic    [       2:0] rm;
  reg_t                 rd;
  logic                 rd_en;
  logic                 rd_fp;
  logic                 fma_acc;
  warp_t                warp;
  seq_t                 seq;
  mask_t                mask;
  logic                 is_fp;
  logic                 last_pass;
  logic                 pass_active;
  logic                 exec_fire;
  logic                 wb_fire;
  logic                 send_last;
  logic                 send_valid;
  logic                 incoming_fp;

  assign is_fp = op inside {DIV_FDIV, DIV_FSQRT};
  assign last_pass = (32'(pass) == PASSES - 1);
  assign pass_active = (mask[{pass, DIV_LANE_W'(0)}+:DIV_LANES] != '0);
  assign exec_fire = exec.valid && exec.ready;
  assign wb_fire = wb.valid && wb.ready;
  assign send_last = (32'(send_beat) == BEATS - 1);
  assign incoming_fp = div_op_e'(exec.inst.uop.op) inside {DIV_FDIV, DIV_FSQRT};

  assign exec.ready = rst_n && (state == STATE_COLLECT);

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= STATE_COLLECT;
      pass <= '0;
      steps_left <= '0;
      send_beat <= '0;
    end else begin
      case (state)
        STATE_COLLECT: begin
          if (exec_fire && 32'(exec.beat) == BEATS - 1) begin
            state <= incoming_fp ? STATE_ROUNDING : STATE_PREPARE;
            pass  <= '0;
          end
        end
        STATE_ROUNDING: begin
          state <= STATE_PREPARE;
        end
        STATE_PREPARE: begin
          if (pass_active) begin
            state <= STATE_STEP;
            steps_left <= is_fp ? FP_STEPS : INT_STEPS;
          end else if (last_pass) begin
            state <= STATE_LOAD;
          end else begin
            pass <= pass + 1'b1;
          end
        end
        STATE_STEP: begin
          steps_left <= steps_left - 1'b1;
          if (steps_left == STEP_W'(1)) begin
            state <= STATE_FINISH;
          end
        end
        STATE_FINISH: begin
          state <= STATE_WRITE;
        end
        STATE_WRITE: begin
          if (last_pass) begin
            state <= STATE_LOAD;
          end else begin
            state <= STATE_PREPARE;
            pass  <= pass + 1'b1;
          end
        end
        STATE_LOAD: begin
          state <= STATE_SEND;
          send_beat <= '0;
        end
        STATE_SEND: begin
          if (wb_fire) begin
            if (send_last) begin
              state <= STATE_COLLECT;
            end else begin
              send_beat <= send_beat + 1'b1;
            end
          end
        end
        default: state <= STATE_COLLECT;
      endcase
    end
  end

  // Operand and result buffers
  warp_data_t                       first;
  warp_data_t                       second;
  logic       [  THREADS-1:0][ 4:0] exceptions;
  logic       [DIV_LANES-1:0][31:0] lane_result;
  logic       [DIV_LANES-1:0][ 4:0] lane_flags;

  // Dynamic rounding modes are read from the fcsr owner's register of the
  // held warp, which is valid from the second cycle after beat 0 is taken,
  // so an FP instruction waits a cycle in STATE_ROUNDING. The scheduler holds
  // a warp's fcsr accesses until its FP results are written back, so the modes
  // cannot change while the instruction is here.
  assign fcsr.frm_warp = warp;

  always_ff @(posedge clk) begin
    if (exec_fire) begin
      if (exec.beat == '0) begin
        pc <= exec.inst.uop.pc;
        op <= div_op_e'(exec.inst.uop.op);
        rm <= exec.inst.uop.rm;
        rd <= exec.inst.uop.rd;
        rd_en <= exec.inst.uop.rd_en;
        rd_fp <= exec.inst.uop.rd_fp;
        fma_acc <= exec.inst.uop.fma_acc;
        warp <= exec.inst.warp;
        seq <= exec.inst.seq;
        mask <= exec.inst.mask;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          if (32'(exec.beat) == beat) begin
            first[beat*LANES+lane]  <= exec.a[lane];
            second[beat*LANES+lane] <= exec.b[lane];
          end
        end
      end
    end else if (state == STATE_WRITE) begin
      for (int lane = 0; lane < DIV_LANES; lane++) begin
        first[{pass, DIV_LANE_W'(lane)}] <= lane_result[lane];
        exceptions[{pass, DIV_LANE_W'(lane)}] <= lane_flags[lane];
      end
    end
  end

  // Lanes
  for (genvar lane = 0; lane < DIV_LANES; lane++) begin : g_lane
    aby_div_lane u_lane (
        .clk    (clk),
        .prepare(state == STATE_PREPARE && pass_active),
        .step   (state == STATE_STEP),
        .finish (state == STATE_FINISH),
        .op     (op),
        .rm     ((rm == RM_DYN) ? fcsr.frm[{pass, DIV_LANE_W'(lane)}] : rm),
        .a      (first[{pass, DIV_LANE_W'(lane)}]),
        .b      (second[{pass, DIV_LANE_W'(lane)}]),
        .result (lane_result[lane]),
        .flags  (lane_flags[lane])
    );
  end

  // Write-back in beat order
  beat_t       load_beat;
  lane_data_t  beat_data;
  lane_flags_t beat_flags;
  lane_mask_t  beat_lanes;
  lane_data_t  send_data;

  assign load_beat = (state == STATE_SEND) ? send_beat + 1'b1 : '0;

  always_comb begin
    beat_data  = '0;
    beat_flags = '0;
    beat_lanes = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      if (32'(send_beat) == beat) begin
        for (int lane = 0; lane < LANES; lane++) begin
          beat_flags[lane] = exceptions[beat*LANES+lane];
          beat_lanes[lane] = mask[beat*LANES+lane];
        end
      end
      if (32'(load_beat) == beat) begin
        for (int lane = 0; lane < LANES; lane++) begin
          beat_data[lane] = first[beat*LANES+lane];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      send_valid <= 1'b0;
    end else if (state == STATE_LOAD) begin
      send_valid <= 1'b1;
    end else if (wb_fire && send_last) begin
      send_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == STATE_LOAD || (wb_fire && !send_last)) begin
      send_data <= beat_data;
    end
  end

  assign wb.valid = send_valid;
  assign wb.warp = warp;
  assign wb.seq = seq;
  assign wb.pc = pc;
  assign wb.mask = mask;
  assign wb.rd = rd;
  assign wb.rd_en = rd_en;
  assign wb.rd_fp = rd_fp;
  assign wb.wr_en = rd_en;
  assign wb.fma_acc = fma_acc;
  assign wb.global_load = 1'b0;
  assign wb.beat = send_beat;
  assign wb.last = send_last;
  assign wb.data = send_data;

  // Flags of FP results, a cycle after their beat is written back. The warp
  // register holds until the next instruction's beat 0 is taken, which is no
  // earlier than that cycle.
  logic        flags_valid;
  beat_t       flags_beat;
  lane_mask_t  flags_lanes;
  lane_flags_t flags;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_valid <= 1'b0;
    end else begin
      flags_valid <= wb_fire && is_fp;
    end
  end

  always_ff @(posedge clk) begin
    if (wb_fire) begin
      flags_beat  <= send_beat;
      flags_lanes <= beat_lanes;
      flags       <= beat_flags;
    end
  end

  assign fcsr.flags_valid = flags_valid;
  assign fcsr.flags_warp = warp;
  assign fcsr.flags_beat = flags_beat;
  assign fcsr.flags_mask = flags_lanes;
  assign fcsr.flags = flags;

endmodule
