// Bank arbiter of the MRF. Each logical bank grants one access a cycle: the
// bank's oldest queued write when the write queue is over half full or a read
// waits on it, otherwise the oldest holder's read, and a debug read only when
// the bank is idle. It drives the row, lane enables and write enable of the
// bank and registers who gets the read data a cycle later.
module aby_mrf_arbiter
  import aby_pkg::*;
  import aby_mrf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [6:0] rows_per_warp,
  input logic [$clog2(MRF_WQ_DEPTH):0] wq_count,
  input logic [MRF_BANKS-1:0] wq_head_valid,
  input warp_t [MRF_BANKS-1:0] wq_head_warp,
  input reg_t [MRF_BANKS-1:0] wq_head_rd,
  input beat_t [MRF_BANKS-1:0] wq_head_beat,
  input lane_mask_t [MRF_BANKS-1:0] wq_head_enable,
  input logic [MRF_HOLDERS-1:0] hold_valid,
  input issue_t [MRF_HOLDERS-1:0] hold_inst,
  input mrf_row_t [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] hold_row,
  input mrf_bank_t [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] hold_bank,
  input logic [MRF_HOLDERS-1:0][MRF_HOLDERS-1:0] older,
  input logic [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] req,
  input beat_t [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] req_beat,
  input logic any_blocked,
  input logic dbg_want,
  input mrf_bank_t dbg_bank,
  input mrf_row_t dbg_row,
  input lane_mask_t dbg_lane_en,
  output logic write_first,
  output logic [MRF_BANKS-1:0] write_req,
  output logic [MRF_BANKS-1:0] write_grant,
  output logic [MRF_BANKS-1:0] read_any,
  output logic [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] read_grant,
  output logic [MRF_BANKS-1:0] dbg_grant,
  output lane_mask_t [MRF_BANKS-1:0] bank_lane_en,
  output logic [MRF_BANKS-1:0] bank_we,
  output mrf_row_t [MRF_BANKS-1:0] bank_row,
  output logic [MRF_BANKS-1:0] ret_valid,
  output logic [MRF_BANKS-1:0] ret_dbg,
  output mrf_holder_t [MRF_BANKS-1:0] ret_holder,
  output logic [MRF_BANKS-1:0][MRF_SOURCE_W-1:0] ret_source,
  output beat_t [MRF_BANKS-1:0] ret_beat
);

  localparam int unsigned NB = MRF_BANKS;
  localparam int unsigned NB_W = MRF_BANK_W;
  localparam int unsigned HOLDERS = MRF_HOLDERS;
  localparam int unsigned SOURCES = MRF_SOURCES;
  localparam int unsigned SOURCE_W = MRF_SOURCE_W;
  localparam int unsigned WQ_COUNT_W = $clog2(MRF_WQ_DEPTH) + 1;

  logic [NB-1:0] bank_read;
  beat_t [NB-1:0] bank_beat;
  mrf_holder_t [NB-1:0] bank_holder;
  logic [NB-1:0][SOURCE_W-1:0] bank_source;

  assign write_first = (wq_count > WQ_COUNT_W'(MRF_WQ_DEPTH / 2)) || any_blocked;
  assign write_req = wq_head_valid;

  always_comb begin
    read_grant = '0;
    read_any = '0;
    bank_holder = '0;
    bank_source = '0;
    bank_read = '0;

    // Oldest holder first, lowest source first within a holder
    for (int h = 0; h < HOLDERS; h++) begin
      for (int j = 0; j < SOURCES; j++) begin
        if (req[h][j]) begin
          read_any[hold_bank[h][j]] = 1'b1;
        end
      end
    end
    for (int b = 0; b < NB; b++) begin
      write_grant[b] = write_req[b] && (write_first || !read_any[b]);
      dbg_grant[b] = dbg_want && dbg_bank == mrf_bank_t'(b) && !write_req[b] && !read_any[b];
    end
    for (int h = 0; h < HOLDERS; h++) begin
      for (int j = 0; j < SOURCES; j++) begin
        logic beaten;
        beaten = 1'b0;
        for (int k = 0; k < HOLDERS; k++) begin
          for (int i = 0; i < SOURCES; i++) begin
            if (req[k][i] && hold_bank[k][i] == hold_bank[h][j] &&
                ((hold_valid[k] && older[k][h] && k != h) || (k == h && i < j))) begin
              beaten = 1'b1;
            end
          end
        end
        read_grant[h][j] = req[h][j] && !beaten && !write_grant[hold_bank[h][j]];
      end
    end

    // At most one read wins a bank, so the winner's number is an OR
    for (int b = 0; b < NB; b++) begin
      for (int h = 0; h < HOLDERS; h++) begin
        for (int j = 0; j < SOURCES; j++) begin
          if (read_grant[h][j] && hold_bank[h][j] == mrf_bank_t'(b)) begin
            bank_read[b]   = 1'b1;
            bank_holder[b] = bank_holder[b] | mrf_holder_t'(h);
            bank_source[b] = bank_source[b] | SOURCE_W'(j);
          end
        end
      end
    end
  end

  // Bank access per logical bank
  always_comb begin
    for (int b = 0; b < NB; b++) begin
      bank_lane_en[b] = '0;
      bank_we[b] = 1'b0;
      bank_row[b] = '0;
      bank_beat[b] = '0;
      if (write_grant[b]) begin
        bank_lane_en[b] = wq_head_enable[b];
        bank_we[b] = 1'b1;
        bank_row[b] = row_of(wq_head_warp[b], wq_head_rd[b][REG_W-1:NB_W], wq_head_beat[b],
                             rows_per_warp);
      end else if (bank_read[b]) begin
        bank_beat[b] = req_beat[bank_holder[b]][bank_source[b]];
        bank_lane_en[b] = beat_mask_slice(hold_inst[bank_holder[b]].mask, bank_beat[b]);
        // Rows per warp are a multiple of BEATS, so a beat-0 row has its low
        // bits clear and an OR places the beat without an adder.
        bank_row[b] = hold_row[bank_holder[b]][bank_source[b]] | mrf_row_t'(bank_beat[b]);
      end else if (dbg_grant[b]) begin
        bank_lane_en[b] = dbg_lane_en;
        bank_row[b] = dbg_row;
      end
    end
  end

  // Read return, one cycle after the grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid <= '0;
      ret_dbg   <= '0;
    end else begin
      ret_valid <= bank_read;
      ret_dbg   <= dbg_grant;
    end
  end

  always_ff @(posedge clk) begin
    ret_holder <= bank_holder;
    ret_source <= bank_source;
    ret_beat   <= bank_beat;
  end

endmodule
