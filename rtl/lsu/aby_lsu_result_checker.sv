// Allocation, commit and output assertions of aby_lsu_result, bound into it
module aby_lsu_result_checker
  import aby_pkg::*;
  import aby_lsu_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          alloc,
    input logic                          free,
    input logic                          commit,
    input logic                          write_valid,
    input result_index_t                 write_index,
    input result_index_t                 next,
    input result_index_t                 out_index,
    input logic                          out_valid,
    input logic                          out_pop,
    input logic [RESULT_ENTRIES-1:0]     committed,
    input logic [$clog2(RESULT_ENTRIES+1)-1:0] used
);

  // Lanes and commits land only in entries allocated and not yet committed
  logic [RESULT_ENTRIES-1:0] allocated;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allocated <= '0;
    end else begin
      for (int e = 0; e < RESULT_ENTRIES; e++) begin
        if (alloc && next == result_index_t'(e)) begin
          allocated[e] <= 1'b1;
        end else if (out_pop && out_index == result_index_t'(e)) begin
          allocated[e] <= 1'b0;
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> free && !allocated[next])
  else $error("result entry allocated while in use");

  assert property (@(posedge clk) disable iff (!rst_n)
    (write_valid || commit) |-> allocated[write_index] && !committed[write_index])
  else $error("result written outside its allocation");

  assert property (@(posedge clk) disable iff (!rst_n) out_pop |-> out_valid)
  else $error("result entry taken before its commit");

  assert property (@(posedge clk) disable iff (!rst_n) int'(used) <= RESULT_ENTRIES)
  else $error("more result entries in use than exist");

endmodule

bind aby_lsu_result aby_lsu_result_checker u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc      (alloc),
    .free       (free),
    .commit     (commit),
    .write_valid(write_valid),
    .write_index(write_index),
    .next       (next),
    .out_index  (out_index),
    .out_valid  (out_valid),
    .out_pop    (out_pop),
    .committed  (committed),
    .used       (used)
);
