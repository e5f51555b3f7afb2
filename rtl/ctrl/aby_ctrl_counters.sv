// 64-bit event counters read as two words
module aby_ctrl_counters
  import aby_pkg::*;
#(
    // Only the unit testbench sets this, so that a counter crosses 2^32 in a short run
    parameter logic [COUNTERS-1:0][63:0] RESET_VALUE = '0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [        COUNTERS-1:0][7:0] add,
    input  logic                             read_valid,
    input  logic [$clog2(COUNTERS)-1:0]      read_index,
    input  logic                             read_high,
    output logic [                31:0]      read_data
);

  localparam int unsigned CNT_W = 64;

  logic [COUNTERS-1:0][CNT_W-1:0] counter_q;
  logic [COUNTERS-1:0][     31:0] high_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counter_q <= RESET_VALUE;
    end else begin
      for (int i = 0; i < COUNTERS; i++) begin
        counter_q[i] <= counter_q[i] + CNT_W'(add[i]);
      end
    end
  end

  // Reading a low word captures the high word of the same counter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_q <= '0;
    end else if (read_valid && !read_high) begin
      high_q[read_index] <= counter_q[read_index][CNT_W-1:32];
    end
  end

  assign read_data = read_high ? high_q[read_index] : counter_q[read_index][31:0];

endmodule
