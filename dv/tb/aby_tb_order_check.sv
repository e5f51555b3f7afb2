// Holders are given to the instructions of one warp in issue order
module aby_tb_order_check
  import aby_pkg::*;
  import aby_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  aby_operand_if operand
);

  // Sequence numbers wrap at 256 and a warp never has 128 instructions in flight
  function automatic bit younger(input seq_t candidate, input seq_t older);
    seq_t distance;
    distance = candidate - older;
    return distance != 0 && distance < 128;
  endfunction

  longint contended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contended <= 0;
    end else begin
      for (int waiting = 0; waiting < ISSUE_W; waiting++) begin
        for (int taken = 0; taken < ISSUE_W; taken++) begin
          if (taken != waiting && operand.valid[waiting] && !operand.ready[waiting] &&
              operand.valid[taken] && operand.inst[taken].warp == operand.inst[waiting].warp) begin
            contended <= contended + 1;
            assert (!(operand.ready[taken] &&
                      younger(operand.inst[taken].seq, operand.inst[waiting].seq)))
            else
              tb_error($sformatf(
                  "warp %0d seq %0d left R for a holder while its older seq %0d waits in R",
                  operand.inst[taken].warp, operand.inst[taken].seq, operand.inst[waiting].seq
              ));
          end
        end
      end
    end
  end

  function automatic void report();
    $display("probe: cycles with two instructions of one warp offered and the older waiting %0d",
             contended);
  endfunction

endmodule

bind aby_sm aby_tb_order_check u_tb_order_check (
  .clk    (clk),
  .rst_n  (rst_n),
  .operand(operand)
);
