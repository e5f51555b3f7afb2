// L1 data array, one single-port RAM per word column
module aby_l1d_data
  import aby_pkg::*;
#(
    parameter int unsigned COLUMNS = L1_READ_BYTES / 4,
    parameter int unsigned ROWS = 256,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input  logic                     clk,
    input  logic [COLUMNS-1:0]       en,
    input  logic                     we,
    input  logic [  ROW_W-1:0]       row,
    input  logic [COLUMNS-1:0][31:0] wdata,
    output logic [COLUMNS-1:0][31:0] rdata
);

  for (genvar col = 0; col < COLUMNS; col++) begin : g_column
    aby_sram_1p #(
        .WIDTH(32),
        .DEPTH(ROWS)
    ) u_column (
        .clk  (clk),
        .en   (en[col]),
        .we   (we),
        .addr (row),
        .wdata(wdata[col]),
        .rdata(rdata[col])
    );
  end

endmodule
