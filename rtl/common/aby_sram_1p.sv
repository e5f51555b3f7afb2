// Single-port RAM wrapper: one access a cycle, no write mask, read data one
// cycle after the address. Synthesis for ASAP7 (ABY_ASAP7) builds arrays over
// 4,096 bits from 256 x 32 fakeram tiles and keeps smaller ones in flops.
module aby_sram_1p #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 256
) (
  input  logic                     clk,
  input  logic                     en,
  input  logic                     we,
  input  logic [$clog2(DEPTH)-1:0] addr,
  input  logic [WIDTH-1:0]         wdata,
  output logic [WIDTH-1:0]         rdata
);

`ifdef ABY_ASAP7
  localparam int unsigned TILE_WIDTH = 32;
  localparam int unsigned TILE_DEPTH = 256;

  if (WIDTH * DEPTH > 4096) begin : g_macro
    localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);

    logic [COLS*TILE_WIDTH-1:0] wide_wdata;
    logic [ROWS-1:0][COLS*TILE_WIDTH-1:0] tile_rdata;
    logic [ROW_W-1:0] row_sel;
    logic [ROW_W-1:0] row_sel_q;

    assign wide_wdata = (COLS * TILE_WIDTH)'(wdata);

    if (ROWS > 1) begin : g_rows
      assign row_sel = ROW_W'(addr >> $clog2(TILE_DEPTH));
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // The row is taken on reads only, so that read data holds through writes
    // as in the flop model below.
    always_ff @(posedge clk) begin
      if (en && !we) begin
        row_sel_q <= row_sel;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col
        fakeram7_256x32 u_tile (
          .clk     (clk),
          .ce_in   (en && (row_sel == ROW_W'(row))),
          .we_in   (we),
          .addr_in (TILE_ADDR_W'(addr)),
          .wd_in   (wide_wdata[col*TILE_WIDTH +: TILE_WIDTH]),
          .rd_out  (tile_rdata[row][col*TILE_WIDTH +: TILE_WIDTH])
        );
      end
    end

    assign rdata = WIDTH'(tile_rdata[row_sel_q]);
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem [DEPTH];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

  // Address in range
  always_ff @(posedge clk) begin
    if (en) begin
      assert (int'(addr) < DEPTH)
      else $error("aby_sram_1p: address %0d beyond depth %0d", addr, DEPTH);
    end
  end

endmodule
