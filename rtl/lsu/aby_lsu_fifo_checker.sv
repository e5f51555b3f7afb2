// Occupancy assertions of aby_lsu_fifo, bound into it
module aby_lsu_fifo_checker #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned COUNT_W = 3
) (
    input logic               clk,
    input logic               rst_n,
    input logic               push,
    input logic               pop,
    input logic [COUNT_W-1:0] count
);

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> count != '0)
  else $error("pop of an empty queue");

  assert property (@(posedge clk) disable iff (!rst_n) push && !pop |-> int'(count) < DEPTH)
  else $error("push into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= DEPTH)
  else $error("queue count beyond its depth");

endmodule

bind aby_lsu_fifo aby_lsu_fifo_checker #(
    .DEPTH  (DEPTH),
    .COUNT_W(COUNT_W)
) u_checker (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .pop  (pop),
    .count(count)
);
