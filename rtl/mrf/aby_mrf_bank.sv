// One physical MRF bank: four lanes of 256 x 32 macros on a shared address
module aby_mrf_bank
  import aby_pkg::*;
(
  input  logic                            clk,
  input  logic [MRF_BANK_LANES-1:0]       lane_en,
  input  logic                            we,
  input  logic [     MRF_ROW_W-1:0]       row,
  input  logic [MRF_BANK_LANES-1:0][31:0] wdata,
  output logic [MRF_BANK_LANES-1:0][31:0] rdata
);

  for (genvar l = 0; l < MRF_BANK_LANES; l++) begin : g_lane
    aby_sram_1p #(
      .WIDTH(32),
      .DEPTH(MRF_ROWS)
    ) u_sram (
      .clk  (clk),
      .en   (lane_en[l]),
      .we   (we),
      .addr (row),
      .wdata(wdata[l]),
      .rdata(rdata[l])
    );
  end

endmodule
