// Look-backs that need no finding
module aby_fixture_guarded #(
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

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  // Guarded, one line and several
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) push == $past(grant))
  else $error("push out of step");

  a_tag_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) $past(
      push
  ) |->
      tag == $past(
      tag
  ))
  else $error("tag moved");

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    a_done :
    assert property (@(posedge clk) disable iff ((!rst_q) || !rst_n)
      $fell(busy[w]) |-> done[w])
    else $error("warp %0d went idle without done", w);
  end

  // Look-backs inside the attempt
  assert property (@(posedge clk) disable iff (!rst_n) push && !grant |=> push && $stable(tag))
  else $error("held push changed");

  assert property (@(posedge clk) disable iff (!rst_n) grant ##1 $rose(push) |-> tag != '0)
  else $error("push rose without a tag");

  assert property (@(posedge clk) disable iff (!rst_n) grant |-> ##2 tag == $past(tag, 2))
  else $error("tag changed behind a grant");

  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !push)
  else $error("push held in reset");

  // Immediate assertions under rst_q
  always_ff @(posedge clk) begin
    if (!rst_n || !rst_q) begin
    end else begin
      if (push) begin
        assert ($past(grant))
        else $error("push without a grant");
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && rst_q && push) assert ($changed(tag) || $past(grant));
  end

  always_ff @(posedge clk) begin
    if (rst_n && rst_q) begin
      unique case (tag[1:0])
        2'd0: assert ($stable(busy));
        2'd1, 2'd2: begin : g_middle
          assert (!$rose(push) || grant)
          else $error("push rose without a grant");
        end
        default: ;
      endcase
    end
  end

endmodule
