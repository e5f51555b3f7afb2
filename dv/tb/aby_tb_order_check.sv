// Holders are given to the instructions of one warp in issue order
module aby_tb_order_check
  import aby_pkg::*;
  import aby_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  aby_issue_if issue,
  aby_operand_if operand
);

  // Issue slot i feeds R lane i in order, so each lane keeps the full issue numbers of what it
  // holds. Seq cannot order them, because it wraps while older work of the warp is outstanding.
  localparam int LANE_HOLD = 4;

  typedef struct {
    int     warp;
    int     seq;
    longint number;
  } held_t;

  longint issued [WARPS];
  held_t  in_lane[ISSUE_W][$];
  longint contended;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contended <= 0;
      for (int w = 0; w < WARPS; w++) issued[w] = 0;
      for (int i = 0; i < ISSUE_W; i++) in_lane[i].delete();
    end else begin
      // what each lane offers
      for (int i = 0; i < ISSUE_W; i++) begin
        if (operand.valid[i]) begin
          assert (in_lane[i].size() > 0 && in_lane[i][0].warp == int'(operand.inst[i].warp) &&
                  in_lane[i][0].seq == int'(operand.inst[i].seq))
          else
            tb_error($sformatf(
                "R lane %0d offers warp %0d seq %0d, which is not the next instruction issued on slot %0d",
                i, operand.inst[i].warp, operand.inst[i].seq, i
            ));
        end
      end

      // a younger instruction never leaves R past an older one of its warp
      for (int waiting = 0; waiting < ISSUE_W; waiting++) begin
        for (int taken = 0; taken < ISSUE_W; taken++) begin
          if (taken != waiting && operand.valid[waiting] && !operand.ready[waiting] &&
              operand.valid[taken] && operand.inst[taken].warp == operand.inst[waiting].warp &&
              in_lane[waiting].size() > 0 && in_lane[taken].size() > 0) begin
            contended <= contended + 1;
            assert (!(operand.ready[taken] &&
                      in_lane[taken][0].number > in_lane[waiting][0].number))
            else
              tb_error($sformatf(
                  "warp %0d seq %0d (issue %0d) left R for a holder while its older seq %0d (issue %0d) waits in R",
                  operand.inst[taken].warp, operand.inst[taken].seq, in_lane[taken][0].number,
                  operand.inst[waiting].seq, in_lane[waiting][0].number
              ));
          end
        end
      end

      // lanes taken, then issues
      for (int i = 0; i < ISSUE_W; i++) begin
        if (operand.valid[i] && operand.ready[i] && in_lane[i].size() > 0) begin
          void'(in_lane[i].pop_front());
        end
      end
      for (int i = 0; i < ISSUE_W; i++) begin
        if (issue.valid[i] && issue.ready[i]) begin
          automatic int w = int'(issue.inst[i].warp);
          assert (in_lane[i].size() < LANE_HOLD)
          else tb_error($sformatf("R lane %0d holds %0d instructions", i, in_lane[i].size() + 1));
          in_lane[i].push_back('{w, int'(issue.inst[i].seq), issued[w]});
          issued[w] = issued[w] + 1;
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
  .issue  (issue),
  .operand(operand)
);
