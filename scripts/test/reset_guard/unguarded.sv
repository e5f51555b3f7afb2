// Look-backs that reach a reset edge
module aby_fixture_unguarded #(
    parameter int WARPS = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             grant,
    input logic             push,
    input logic [WARPS-1:0] busy,
    input logic [WARPS-1:0] done,
    input logic [7:0]       tag
);

  logic rst_q;

  always_ff @(posedge clk) rst_q <= rst_n;

  assert property (@(posedge clk) disable iff (!rst_n) push == $past(grant))  // expect unguarded
  else $error("push out of step");

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    a_done :
    assert property (@(posedge clk) disable iff (!rst_n)  // expect unguarded
      $rose(
          done[w]
      ) |-> !busy[w])
    else $error("warp %0d done while busy", w);
  end

  assert property (@(posedge clk) (grant |=> push) and $stable(tag))  // expect unguarded
  else $error("grant not followed by a push");

  assert property (@(posedge clk) disable iff (!rst_q) $changed(tag) |-> push)  // expect unguarded
  else $error("tag changed without a push");

  assert property (@(posedge clk) disable iff (!rst_n) grant |=> $past(tag, 2) != '0)  // expect unguarded
  else $error("grant on an empty tag");

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (push) assert ($past(grant));  // expect unguarded
    end
  end

  always_ff @(posedge clk) begin
    if (rst_q) begin
    end else begin
      case (tag[0])
        1'b1: assert ($fell(push));  // expect unguarded
        default: ;
      endcase
    end
  end

endmodule
