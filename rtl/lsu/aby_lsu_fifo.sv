// In-order queue of the load-store unit in flops, with its head and the entry behind it readable
module aby_lsu_fifo #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic             push,
    input logic [WIDTH-1:0] push_data,
    input logic             pop,

    output logic [  WIDTH-1:0] head,
    output logic [  WIDTH-1:0] second,
    output logic [COUNT_W-1:0] count
);

  logic [DEPTH-1:0][WIDTH-1:0] entry;
  logic [PTR_W-1:0] read_ptr;
  logic [PTR_W-1:0] write_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_ptr] <= push_data;
    end
  end

  assign head   = entry[read_ptr];
  assign second = entry[read_ptr+1'b1];

endmodule
