// Simulation model of the ASAP7 fakeram7_256x32 macro for gate-level runs.
// The platform gives the macro no function, so we model it like the
// behavioural branch of aby_sram_1p: read data changes only after a read and
// holds through writes and idle cycles.
module fakeram7_256x32 (
  input  wire        clk,
  input  wire        ce_in,
  input  wire        we_in,
  input  wire [7:0]  addr_in,
  input  wire [31:0] wd_in,
  output reg  [31:0] rd_out
);

  reg [31:0] mem [0:255];

`ifdef ABY_GATE_ZERO_START
  integer i;
  initial begin
    rd_out = 32'd0;
    for (i = 0; i < 256; i = i + 1) mem[i] = 32'd0;
  end
`endif

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
