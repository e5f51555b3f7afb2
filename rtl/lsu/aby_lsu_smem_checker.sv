// Pass and bank-port assertions of aby_lsu_smem, bound into it
module aby_lsu_smem_checker
  import aby_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  head_valid,
    input logic                  launch,
    input logic                  rmw_block,
    input logic                  replaying,
    input logic                  result_free,
    input logic                  is_atomic,
    input mask_t                 pending,
    input mask_t                 served,
    input mask_t                 leader,
    input logic                  b_valid,
    input logic                  b_word_store,
    input logic                  modify_active,
    input logic                  bank_we,
    input logic [SMEM_BANKS-1:0] bank_en
);

  // A pass is planned only for a queued instruction with a result entry, and never
  // in the cycle that a modify step needs the banks for
  assert property (@(posedge clk) disable iff (!rst_n)
    launch |-> head_valid && !rmw_block && (replaying || result_free))
  else $error("shared pass planned without an instruction, a result entry or the banks");

  assert property (@(posedge clk) disable iff (!rst_n) !(b_valid && modify_active))
  else $error("bank pass and modify step in one cycle");

  // Every pass with pending lanes serves one, so an access takes at most THREADS passes
  assert property (@(posedge clk) disable iff (!rst_n)
    launch && pending != '0 |-> (served & pending) != '0 && (served & ~pending) == '0)
  else $error("shared pass served no pending thread");

  // A replay stays on the head
  assert property (@(posedge clk) disable iff (!rst_n) replaying |-> head_valid)
  else $error("replay without its instruction at the head");

  // Atomics apply one thread per bank per pass, so threads on one word go in lane order
  assert property (@(posedge clk) disable iff (!rst_n) launch && is_atomic |-> served == leader)
  else $error("atomic pass served a broadcast group");

  // Banks are written only by a word-store pass or a modify step
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_we && (bank_en != '0) |-> (b_valid && b_word_store) || modify_active)
  else $error("shared bank written outside a store");

endmodule

bind aby_lsu_smem aby_lsu_smem_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .head_valid   (head_valid),
    .launch       (launch),
    .rmw_block    (rmw_block),
    .replaying    (replaying),
    .result_free  (result_free),
    .is_atomic    (is_atomic),
    .pending      (pending),
    .served       (served),
    .leader       (leader),
    .b_valid      (b_valid),
    .b_word_store (b_word_store),
    .modify_active(modify_active),
    .bank_we      (bank_we),
    .bank_en      (bank_en)
);
