// Handshake, beat order, completion and flag timing checks of the divider
module aby_div_checker
  import aby_pkg::*;
#(
    localparam int unsigned HEADER_W = WARP_W + $bits(seq_t) + 32 + THREADS + REG_W + 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      exec_valid,
    input logic                      exec_ready,
    input beat_t                     exec_beat,
    input logic                      wb_valid,
    input logic                      wb_ready,
    input beat_t                     wb_beat,
    input logic                      wb_last,
    input logic       [HEADER_W-1:0] wb_header,
    input lane_data_t                wb_data,
    input logic                      flags_valid,
    input beat_t                     flags_beat,
    input warp_t                     flags_warp,
    input warp_t                     wb_warp
);

  logic  exec_fire;
  logic  wb_fire;
  beat_t exec_expected;
  beat_t wb_expected;
  logic  open_instruction;

  assign exec_fire = exec_valid && exec_ready;
  assign wb_fire   = wb_valid && wb_ready;

  // Instruction tracking
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_expected <= '0;
      wb_expected <= '0;
      open_instruction <= 1'b0;
    end else begin
      if (exec_fire) begin
        exec_expected <= (32'(exec_beat) == BEATS - 1) ? '0 : exec_beat + 1'b1;
      end
      if (wb_fire) begin
        wb_expected <= wb_last ? '0 : wb_beat + 1'b1;
      end
      if (exec_fire && 32'(exec_beat) == BEATS - 1) begin
        open_instruction <= 1'b1;
      end else if (wb_fire && wb_last) begin
        open_instruction <= 1'b0;
      end
    end
  end

  // One cycle behind rst_n, so that no $past attempt reads the reset edge
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  // Write-back handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid && !wb_ready |=> wb_valid && $stable(
      wb_beat
  ) && $stable(
      wb_last
  ) && $stable(
      wb_header
  ) && $stable(
      wb_data
  ))
  else $error("wb payload changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n) wb_fire |-> wb_beat == wb_expected)
  else $error("wb beat out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid |-> wb_last == (32'(wb_beat) == BEATS - 1))
  else $error("wb last does not mark the final beat");

  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> open_instruction)
  else $error("wb beat without a collected instruction");

  // One instruction at a time
  assert property (@(posedge clk) disable iff (!rst_n) exec_fire |-> !open_instruction)
  else $error("beat accepted while an instruction is in the divider");

  assert property (@(posedge clk) disable iff (!rst_n) exec_fire |-> exec_beat == exec_expected)
  else $error("exec beat out of order");

  // Flags follow their beat by a cycle
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) flags_valid |-> $past(
      wb_fire
  ) && flags_beat == $past(
      wb_beat
  ) && flags_warp == $past(
      wb_warp
  ))
  else $error("flags without their result beat");

endmodule

bind aby_div aby_div_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .exec_valid(exec.valid),
    .exec_ready(exec.ready),
    .exec_beat(exec.beat),
    .wb_valid(wb.valid),
    .wb_ready(wb.ready),
    .wb_beat(wb.beat),
    .wb_last(wb.last),
    .wb_header({wb.warp, wb.seq, wb.pc, wb.mask, wb.rd, wb.rd_en, wb.rd_fp, wb.wr_en, wb.fma_acc}),
    .wb_data(wb.data),
    .flags_valid(fcsr.flags_valid),
    .flags_beat(fcsr.flags_beat),
    .flags_warp(fcsr.flags_warp),
    .wb_warp(wb.warp)
);
