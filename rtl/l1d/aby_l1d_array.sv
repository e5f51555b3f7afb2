// L1 data array port: queued direct beats first, then store hits, installs and reads
module aby_l1d_array
  import aby_pkg::*;
#(
    parameter  int unsigned SETS         = 64,
    parameter  int unsigned COLUMNS      = L1_READ_BYTES / 4,
    parameter  int unsigned SEGMENTS     = LINE_WORDS / COLUMNS,
    parameter  int unsigned FILL_BUFFERS = 8,
    localparam int unsigned FB_W         = $clog2(FILL_BUFFERS),
    localparam int unsigned SET_W        = $clog2(SETS),
    localparam int unsigned WAY_W        = $clog2(L1_WAYS),
    localparam int unsigned SEG_W        = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1,
    localparam int unsigned MSHR_W       = $clog2(L1_MSHRS)
) (
    input logic clk,

    input logic                                           direct_write,
    input logic [      MSHR_W-1:0]                        direct_mshr,
    input logic [             1:0]                        direct_index,
    input logic [  AXI_DATA_W-1:0]                        direct_data,
    input logic                                           store_write,
    input logic [       SET_W-1:0]                        store_set,
    input logic [       WAY_W-1:0]                        store_way,
    input logic [       SEG_W-1:0]                        store_seg,
    input logic [  LINE_WORDS-1:0]                        store_words,
    input logic [  LINE_WORDS-1:0][           31:0]       store_data,
    input logic                                           install_write,
    input logic [      MSHR_W-1:0]                        install_mshr,
    input logic [        FB_W-1:0]                        install_fb,
    input logic [       SEG_W-1:0]                        install_seg,
    input logic                                           issue_read,
    input logic [       SET_W-1:0]                        issue_set,
    input logic [       WAY_W-1:0]                        issue_way,
    input logic [       SEG_W-1:0]                        issue_seg,
    input logic [    L1_MSHRS-1:0][LINE_ADDR_W-1:0]       mshr_line,
    input logic [    L1_MSHRS-1:0][      WAY_W-1:0]       mshr_way,
    input logic [FILL_BUFFERS-1:0][ LINE_WORDS-1:0][31:0] fb_data,

    output logic [COLUMNS-1:0][31:0] rdata
);

  localparam int unsigned ROWS = SETS * L1_WAYS * SEGMENTS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BEAT_WORDS = AXI_DATA_W / 32;

  function automatic logic [ROW_W-1:0] row_of(logic [SET_W-1:0] set, logic [WAY_W-1:0] way,
                                              logic [SEG_W-1:0] seg);
    if (SEGMENTS > 1) begin
      return ROW_W'({set, way, seg});
    end else begin
      return ROW_W'({set, way});
    end
  endfunction

  logic [COLUMNS-1:0] array_en;
  logic array_we;
  logic [ROW_W-1:0] array_row;
  logic [COLUMNS-1:0][31:0] array_wdata;

  always_comb begin
    array_en = '0;
    array_we = 1'b0;
    array_row = '0;
    array_wdata = '0;
    if (direct_write) begin
      array_we = 1'b1;
      array_row = row_of(
        mshr_line[direct_mshr][SET_W-1:0],
        mshr_way[direct_mshr],
        SEG_W'((int'(direct_index) * BEAT_WORDS) / COLUMNS)
      );
      for (int c = 0; c < COLUMNS; c++) begin
        if (c / BEAT_WORDS == (int'(direct_index) * BEAT_WORDS % COLUMNS) / BEAT_WORDS) begin
          array_en[c] = 1'b1;
          array_wdata[c] = direct_data[(c%BEAT_WORDS)*32+:32];
        end
      end
    end else if (store_write) begin
      array_we  = 1'b1;
      array_row = row_of(store_set, store_way, store_seg);
      for (int c = 0; c < COLUMNS; c++) begin
        array_en[c] = store_words[int'(store_seg)*COLUMNS+c];
        array_wdata[c] = store_data[int'(store_seg)*COLUMNS+c];
      end
    end else if (install_write) begin
      array_we  = 1'b1;
      array_row = row_of(mshr_line[install_mshr][SET_W-1:0], mshr_way[install_mshr], install_seg);
      array_en  = '1;
      for (int c = 0; c < COLUMNS; c++) begin
        array_wdata[c] = fb_data[install_fb][int'(install_seg)*COLUMNS+c];
      end
    end else if (issue_read) begin
      array_row = row_of(issue_set, issue_way, issue_seg);
      array_en  = '1;
    end
  end

  aby_l1d_data #(
      .COLUMNS(COLUMNS),
      .ROWS   (ROWS)
  ) u_data (
      .clk  (clk),
      .en   (array_en),
      .we   (array_we),
      .row  (array_row),
      .wdata(array_wdata),
      .rdata(rdata)
  );

endmodule
