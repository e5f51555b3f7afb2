// Guard registers of the wrong shape
module aby_fixture_reset_register (  // expect register
    input logic clk,
    input logic rst_n,
    input logic grant,
    input logic push
);

  logic rst_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rst_q <= 1'b0;  // expect register
    end else begin
      rst_q <= rst_n;  // expect register
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) push == $past(grant))
  else $error("push out of step");

endmodule

module aby_fixture_no_register (  // expect register
    input logic clk,
    input logic rst_n,
    input logic grant,
    input logic push
);

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) push == $past(grant))
  else $error("push out of step");

endmodule

module aby_fixture_port_register (
    input logic clk,
    input logic rst_n,
    input logic rst_q,  // expect register
    input logic grant,
    input logic push
);

  always_ff @(posedge clk) rst_q <= rst_n;

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) push == $past(grant))
  else $error("push out of step");

endmodule
