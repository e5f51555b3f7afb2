// Handshake, beat order and completion checks of the integer lanes
module aby_alu_checker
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
    input logic                      branch_valid,
    input logic                      skid_valid
);

  localparam int unsigned DEPTH = 3;
  localparam int unsigned COUNT_W = 3;

  logic                exec_fire;
  logic                wb_fire;
  beat_t               exec_expected;
  beat_t               wb_expected;
  logic  [COUNT_W-1:0] beats_in_flight;
  logic  [COUNT_W-1:0] open_instructions;

  assign exec_fire = exec_valid && exec_ready;
  assign wb_fire   = wb_valid && wb_ready;

  // Beat and instruction counts
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_expected <= '0;
      wb_expected <= '0;
      beats_in_flight <= '0;
      open_instructions <= '0;
    end else begin
      if (exec_fire) begin
        exec_expected <= (32'(exec_beat) == BEATS - 1) ? '0 : exec_beat + 1'b1;
      end
      if (wb_fire) begin
        wb_expected <= wb_last ? '0 : wb_beat + 1'b1;
      end
      beats_in_flight <= beats_in_flight + COUNT_W'(exec_fire) - COUNT_W'(wb_fire);
      open_instructions <= open_instructions
          + COUNT_W'(exec_fire && 32'(exec_beat) == BEATS - 1)
          - COUNT_W'(wb_fire && wb_last);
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

  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> beats_in_flight != '0)
  else $error("wb beat without an accepted beat");

  assert property (@(posedge clk) disable iff (!rst_n) wb_fire && wb_last |-> open_instructions != '0)
  else $error("second last beat for one instruction");

  assert property (@(posedge clk) disable iff (!rst_n) beats_in_flight <= COUNT_W'(DEPTH))
  else $error("more beats in flight than stages");

  // The skid holds a beat only behind a held write-back
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> wb_valid)
  else $error("skid holds a beat while write-back is empty");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) !$past(
      skid_valid
  ) && skid_valid |-> $past(
      wb_valid && !wb_ready
  ))
  else $error("skid filled while write-back was free");

  // Dispatch side
  assert property (@(posedge clk) disable iff (!rst_n) exec_fire |-> exec_beat == exec_expected)
  else $error("exec beat out of order");

  // Control outcome goes out in the cycle after its beat is accepted
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) branch_valid |-> $past(exec_fire))
  else $error("branch outcome without a beat accepted in the cycle before");

endmodule

bind aby_alu aby_alu_checker u_checker (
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
    .branch_valid(branch.valid),
    .skid_valid(skid_valid)
);
