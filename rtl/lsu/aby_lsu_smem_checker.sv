// Pass and bank-port assertions of aby_lsu_smem, bound into it
module aby_lsu_smem_checker
  import aby_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   start_valid,
    input logic                   idle,
    input logic                   done,
    input logic                   in_pass,
    input logic                   in_modify,
    input logic                   is_atomic,
    input logic                   is_word_store,
    input mask_t                  pending,
    input mask_t                  served,
    input mask_t                  leader,
    input logic                   bank_we,
    input logic  [SMEM_BANKS-1:0] bank_en
);

  // Starts only when idle
  assert property (@(posedge clk) disable iff (!rst_n) start_valid |-> idle)
  else $error("shared access started while busy");

  // Every pass serves a pending thread, so an access takes at most THREADS passes
  assert property (@(posedge clk) disable iff (!rst_n) in_pass |-> (served & pending) != '0)
  else $error("shared pass served no thread");

  // Pending threads only ever leave, except at a start
  assert property (@(posedge clk) disable iff (!rst_n) !idle |=> (pending & ~$past(pending)) == '0)
  else $error("pending thread set grew during an access");

  // Atomics apply one thread per bank per pass, so threads on one word go in lane order
  assert property (@(posedge clk) disable iff (!rst_n) in_pass && is_atomic |-> served == leader)
  else $error("atomic pass served a broadcast group");

  // Banks are written only by a word-store pass or a modify step
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_we && (bank_en != '0) |-> (in_pass && is_word_store) || in_modify)
  else $error("shared bank written outside a store");

  assert property (@(posedge clk) disable iff (!rst_n) done |=> !done)
  else $error("shared done held for more than a cycle");

endmodule

bind aby_lsu_smem aby_lsu_smem_checker u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .start_valid  (start_valid),
    .idle         (idle),
    .done         (done),
    .in_pass      (state == SMEM_PASS),
    .in_modify    (state == SMEM_MODIFY),
    .is_atomic    (is_atomic),
    .is_word_store(is_word_store),
    .pending      (pending),
    .served       (served),
    .leader       (leader),
    .bank_we      (bank_we),
    .bank_en      (bank_en)
);
