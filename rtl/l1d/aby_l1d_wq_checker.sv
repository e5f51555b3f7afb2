// Store queue and write issue assertions, bound into aby_l1d_wq
module aby_l1d_wq_checker
  import aby_pkg::*;
#(
    parameter int unsigned B_DEPTH = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       push_valid,
    input logic                       full,
    input logic                       start_store,
    input logic                       start_atomic,
    input logic                       head_blocked,
    input logic                       b_pop,
    input logic [        B_DEPTH-1:0] b_valid,
    input logic [$clog2(B_DEPTH)-1:0] b_head,
    input logic                       bvalid,
    input logic                       bready,
    input logic [       AXI_ID_W-1:0] bid
);

  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> !full)
  else $error("store pushed into a full queue");

  assert property (@(posedge clk) disable iff (!rst_n) start_store |-> !head_blocked && !start_atomic)
  else $error("store issued past an older read of its line");

  // Every store B matches the oldest write in the tracker
  assert property (@(posedge clk) disable iff (!rst_n) b_pop |-> b_valid[b_head])
  else $error("store B with no write outstanding");

  assert property (@(posedge clk) disable iff (!rst_n) bvalid && bready && bid == AXI_STORE_ID |-> b_pop)
  else $error("store B not counted");

endmodule

bind aby_l1d_wq aby_l1d_wq_checker u_checker (.*);
