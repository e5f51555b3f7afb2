// Forms the check does not analyse
module aby_fixture_unparsed #(
    parameter int DEPTH = 2
) (
    input logic       clk,
    input logic       rst_n,
    input logic       grant,
    input logic       push,
    input logic [7:0] tag
);

  logic rst_q;
  logic grant_q;

  always_ff @(posedge clk) rst_q <= rst_n;

  assign grant_q = $past(grant);  // expect unparsed

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) push == $past(grant, DEPTH))  // expect unparsed
  else $error("push out of step");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) push == $past(grant, 2))  // expect depth
  else $error("push out of step");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $rose_gclk(push) |-> grant)  // expect unparsed
  else $error("push without a grant");

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) push |-> `ABY_GRANTED)  // expect unparsed
  else $error("push without a grant");

  property p_push_granted;
    @(posedge clk) disable iff (!rst_n) push |-> $past(grant);  // expect unparsed
  endproperty  // expect unparsed

  assert property (p_push_granted);

  always_comb begin
    assert ($past(grant) || !push);  // expect unparsed
  end

  always_ff @(posedge clk) begin
    if (rst_n && rst_q) begin
      fork
        assert ($past(grant) || !push);  // expect unparsed
      join
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) push == $past(grant)  // expect unparsed
  else $error("property not closed");

endmodule
