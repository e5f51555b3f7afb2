// Write-queue port invariants of the RFC, bound into aby_rfc_queue
module aby_rfc_queue_checker
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  ready0,
    input logic                  ready1,
    input logic [RFC_WRITES-1:0] wr_valid,
    input logic [RFC_WRITES-1:0] push_valid,
    input logic [RFC_WRITES-1:0] port_valid
);

  // Grants only against the write queue's credits, in port order
  assert property (@(posedge clk) disable iff (!rst_n)
    (wr_valid[0] -> ready0) && (wr_valid[1] -> ready1 && wr_valid[0]))
  else $error("aby_rfc: write-queue port granted without a credit");

  // The ports carry exactly the registered grants of the cycle before
  assert property (@(posedge clk) disable iff (!rst_n) port_valid == push_valid)
  else $error("aby_rfc: write-queue port valid not from the push register");

  // The $past property below also skips the first edge after a reset, where
  // $past still returns the cycle that the reset cleared
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
  end

  assert property (@(posedge clk) disable iff (!rst_n || !rst_q) push_valid == $past(wr_valid))
  else $error("aby_rfc: push stage out of step with the grants");

endmodule

bind aby_rfc_queue aby_rfc_queue_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .ready0    (mrfwr0.ready),
    .ready1    (mrfwr1.ready),
    .wr_valid  (wr_valid),
    .push_valid(push_valid),
    .port_valid({mrfwr1.valid, mrfwr0.valid})
);
