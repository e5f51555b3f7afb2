// Handshake, beat order and write-back sharing checks of the FP lanes
module aby_fpu_checker
  import aby_pkg::*;
#(
    localparam int unsigned HEADER_W = WARP_W + $bits(seq_t) + 32 + THREADS + REG_W + 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      exec_valid,
    input logic                      exec_ready,
    input warp_t                     exec_warp,
    input beat_t                     exec_beat,
    input logic                      wb_valid,
    input logic                      wb_ready,
    input warp_t                     wb_warp,
    input beat_t                     wb_beat,
    input logic                      wb_last,
    input logic       [HEADER_W-1:0] wb_header,
    input lane_data_t                wb_data,
    input logic                      lane_load,
    input logic                      sfu_start,
    input logic                      sfu_take,
    input logic                      sfu_done,
    input logic                      lane_to_out,
    input logic                      out_is_sfu,
    input logic                      skid_valid,
    input logic                      skid_behind_sfu
);

  localparam int unsigned COUNT_W = 4;
  localparam int unsigned LANE_DEPTH = 5;
  localparam int unsigned SFU_DEPTH = 5;

  logic exec_fire;
  logic wb_fire;
  beat_t [WARPS-1:0] exec_expected;
  beat_t [WARPS-1:0] wb_expected;
  logic [COUNT_W-1:0] beats_in_flight;
  logic [COUNT_W-1:0] sfu_in_flight;
  logic [2**COUNT_W-1:0] sfu_kind;
  logic [2**COUNT_W-1:0] sfu_kind_next;

  assign exec_fire = exec_valid && exec_ready;
  assign wb_fire   = wb_valid && wb_ready;

  // Expected beat per warp and beats in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_expected <= '0;
      wb_expected <= '0;
      beats_in_flight <= '0;
    end else begin
      if (exec_fire) begin
        exec_expected[exec_warp] <= (32'(exec_beat) == BEATS - 1) ? '0 : exec_beat + 1'b1;
      end
      if (wb_fire) begin
        wb_expected[wb_warp] <= wb_last ? '0 : wb_beat + 1'b1;
      end
      beats_in_flight <= beats_in_flight + COUNT_W'(exec_fire) - COUNT_W'(wb_fire);
    end
  end

  // Kind of every beat in flight, oldest first, and the SFU beats among them
  always_comb begin
    sfu_kind_next = sfu_kind;
    if (wb_fire) begin
      sfu_kind_next = sfu_kind_next >> 1;
    end
    if (exec_fire) begin
      sfu_kind_next[beats_in_flight-COUNT_W'(wb_fire)] = sfu_start;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sfu_kind <= '0;
      sfu_in_flight <= '0;
    end else begin
      sfu_kind <= sfu_kind_next;
      sfu_in_flight <= sfu_in_flight + COUNT_W'(sfu_start) - COUNT_W'(wb_fire && out_is_sfu);
    end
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

  // One last beat per instruction, beats in order
  assert property (@(posedge clk) disable iff (!rst_n) wb_fire |-> wb_beat == wb_expected[wb_warp])
  else $error("wb beat out of order");

  assert property (@(posedge clk) disable iff (!rst_n)
      wb_valid |-> wb_last == (32'(wb_beat) == BEATS - 1))
  else $error("wb last does not mark the final beat");

  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> beats_in_flight != '0)
  else $error("wb beat without an accepted beat");

  assert property (@(posedge clk) disable iff (!rst_n)
      beats_in_flight <= COUNT_W'(LANE_DEPTH + SFU_DEPTH))
  else $error("more beats in flight than the pipeline and the SFU hold");

  assert property (@(posedge clk) disable iff (!rst_n) exec_fire |-> exec_beat == exec_expected[exec_warp])
  else $error("exec beat out of order");

  // SFU and FMA lanes share the output stage without collision
  assert property (@(posedge clk) disable iff (!rst_n) sfu_take |-> !lane_to_out)
  else $error("SFU result and lane result meet at the output stage");

  // Results leave in the order their beats came in
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> out_is_sfu == sfu_kind[0])
  else $error("FP result presented out of order");

  assert property (@(posedge clk) disable iff (!rst_n) !(lane_load && sfu_start))
  else $error("one beat sent to the lanes and the SFU");

  assert property (@(posedge clk) disable iff (!rst_n) sfu_done |-> sfu_in_flight != '0)
  else $error("SFU result without an SFU beat");

  assert property (@(posedge clk) disable iff (!rst_n) sfu_take |=> out_is_sfu && wb_valid)
  else $error("SFU result taken but not presented");

  // The skid holds a lane beat only behind a held write-back or an older SFU beat
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> wb_valid || skid_behind_sfu)
  else $error("skid holds a beat while write-back is free and no SFU beat is ahead");

  assert property (@(posedge clk) disable iff (!rst_n) skid_behind_sfu |-> sfu_in_flight != '0)
  else $error("skid waits on an SFU beat that is not in flight");

  assert property (@(posedge clk) !rst_n |-> !exec_ready)
  else $error("exec ready during reset");

endmodule

bind aby_fpu aby_fpu_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .exec_valid(exec.valid),
    .exec_ready(exec.ready),
    .exec_warp(exec.inst.warp),
    .exec_beat(exec.beat),
    .wb_valid(wb.valid),
    .wb_ready(wb.ready),
    .wb_warp(wb.warp),
    .wb_beat(wb.beat),
    .wb_last(wb.last),
    .wb_header({wb.warp, wb.seq, wb.pc, wb.mask, wb.rd, wb.rd_en, wb.rd_fp, wb.wr_en, wb.fma_acc}),
    .wb_data(wb.data),
    .lane_load(lane_load),
    .sfu_start(sfu_start),
    .sfu_take(sfu_take),
    .sfu_done(sfu_done),
    .lane_to_out(stage3_to_out || skid_to_out),
    .out_is_sfu(out_is_sfu),
    .skid_valid(skid_valid),
    .skid_behind_sfu(skid_valid && skid_ahead != '0)
);
