// Debug reads of one lane of a warp register. A request waits for its bank
// to be idle and for any queued write of its register, and an unwritten
// register reads as zero without a bank access.
module aby_mrf_debug
  import aby_pkg::*;
  import aby_mrf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [6:0] rows_per_warp,
  aby_debug_if.mrf dbg,
  input logic [WARPS-1:0][MRF_WRITTEN_REGS-1:0][BEATS-1:0] written,
  input logic [MRF_WQ_DEPTH-1:0] wq_entry_valid,
  input warp_t [MRF_WQ_DEPTH-1:0] wq_entry_warp,
  input reg_t [MRF_WQ_DEPTH-1:0] wq_entry_rd,
  input logic [MRF_BANKS-1:0] dbg_grant,
  input logic [MRF_BANKS-1:0] ret_dbg,
  input lane_data_t [MRF_BANKS-1:0] bank_rdata,
  output logic dbg_want,
  output mrf_bank_t dbg_bank,
  output mrf_row_t dbg_row,
  output lane_mask_t dbg_lane_en
);

  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned NB_W = MRF_BANK_W;

  logic dbg_pend;
  warp_t dbg_warp;
  reg_t dbg_reg;
  logic [4:0] dbg_lane;
  logic dbg_blocked;
  beat_t dbg_beat;
  logic [LANE_W-1:0] dbg_lane_index;
  logic dbg_written;
  logic dbg_zero;

  if (BEATS > 1) begin : g_beat
    assign dbg_beat = beat_t'(dbg_lane >> LANE_W);
  end else begin : g_one_beat
    assign dbg_beat = '0;
  end

  assign dbg_lane_index = dbg_lane[LANE_W-1:0];
  assign dbg_bank = bank_of(dbg_warp[NB_W-1:0], dbg_reg[NB_W-1:0]);
  assign dbg_row = row_of(dbg_warp, dbg_reg[REG_W-1:NB_W], dbg_beat, rows_per_warp);
  assign dbg_lane_en = lane_mask_t'(1) << dbg_lane_index;
  assign dbg_written = written[dbg_warp][dbg_reg][dbg_beat];
  assign dbg_blocked = queued(dbg_warp, dbg_reg, wq_entry_valid, wq_entry_warp, wq_entry_rd);
  assign dbg_want = dbg_pend && !dbg_blocked && dbg_written;
  assign dbg_zero = dbg_pend && !dbg_blocked && !dbg_written;

  // Request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_pend <= 1'b0;
    end else if (dbg_zero || (|dbg_grant)) begin
      dbg_pend <= 1'b0;
    end else if (dbg.rd_req && !dbg_pend) begin
      dbg_pend <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (dbg.rd_req && !dbg_pend) begin
      dbg_warp <= dbg.sel_warp;
      dbg_reg  <= dbg.sel_reg;
      dbg_lane <= dbg.sel_lane;
    end
  end

  // Answer, registered a cycle after the bank data returns so that the
  // control unit sees flops only
  word_t answer_data;

  always_comb begin
    answer_data = '0;
    for (int b = 0; b < MRF_BANKS; b++) begin
      if (ret_dbg[b]) begin
        answer_data = bank_rdata[b][dbg_lane_index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg.rd_valid <= 1'b0;
    end else begin
      dbg.rd_valid <= dbg_zero || (|ret_dbg);
    end
  end

  always_ff @(posedge clk) begin
    if (dbg_zero || (|ret_dbg)) begin
      dbg.rd_data <= answer_data;
    end
  end

endmodule
