// Order and handshake checks of the L1's request intake, bound into it
module aby_l1d_intake_checker
  import aby_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic [DMEM_TAG_W-1:0] in_tag,
    input logic                  head_valid,
    input logic                  spare_valid,
    input logic                  req_taken,
    input logic [DMEM_TAG_W-1:0] req_tag
);

  // The spare fills only behind a head, and ready comes from the spare alone
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> head_valid)
  else $error("intake spare holds a request without a head");

  assert property (@(posedge clk) disable iff (!rst_n) spare_valid |-> !in_ready)
  else $error("intake ready while the spare is full");

  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("intake ready during reset");

  // A head that is not taken stays, and a request pushed into an empty intake
  // is the next head
  assert property (@(posedge clk) disable iff (!rst_n)
      head_valid && !req_taken |=> head_valid && $stable(
      req_tag
  ))
  else $error("intake head changed before it was taken");

  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && in_ready && (!head_valid || req_taken) && !spare_valid |=> head_valid
      && req_tag == $past(
      in_tag
  ))
  else $error("request did not enter the empty intake's head");

  assert property (@(posedge clk) disable iff (!rst_n) req_taken |-> head_valid)
  else $error("empty intake head taken");

endmodule

bind aby_l1d_intake aby_l1d_intake_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_tag     (in_tag),
    .head_valid (head_valid),
    .spare_valid(spare_valid),
    .req_taken  (req_taken),
    .req_tag    (req_tag)
);
