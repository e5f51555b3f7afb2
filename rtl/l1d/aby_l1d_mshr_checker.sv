// Tag and MSHR file assertions, bound into aby_l1d_mshr
module aby_l1d_mshr_checker
  import aby_pkg::*;
#(
    localparam int unsigned SETS = L1_BYTES / (LINE_BYTES * L1_WAYS),
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned TAG_W = LINE_ADDR_W - SET_W,
    localparam int unsigned MSHR_W = $clog2(L1_MSHRS),
    localparam int unsigned TARGETS = 4,
    localparam int unsigned TARGET_W = $clog2(TARGETS)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            accept_alloc,
    input logic                                            accept_merge,
    input logic                                            accept_atomic,
    input logic                                            ifill_accept,
    input logic [  MSHR_W-1:0]                             free_mshr,
    input logic [  MSHR_W-1:0]                             req_merge_mshr,
    input logic [L1_MSHRS-1:0]                             mshr_valid,
    input logic [L1_MSHRS-1:0]                             mshr_load,
    input logic [L1_MSHRS-1:0]                             mshr_no_install,
    input logic [L1_MSHRS-1:0][LINE_ADDR_W-1:0]            mshr_line,
    input logic [L1_MSHRS-1:0][     TARGET_W:0]            mshr_count,
    input logic [    SETS-1:0][    L1_WAYS-1:0]            tag_valid,
    input logic [    SETS-1:0][    L1_WAYS-1:0][TAG_W-1:0] tag_value
);

  // One allocation a cycle, into a free MSHR
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {accept_alloc, accept_atomic, ifill_accept}
  ))
  else $error("two MSHR allocations in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
    (accept_alloc || accept_atomic || ifill_accept) |-> !mshr_valid[free_mshr])
  else $error("allocation into busy MSHR %0d", free_mshr);

  // A merge lands in an open load MSHR with a free target
  assert property (@(posedge clk) disable iff (!rst_n)
    accept_merge |-> mshr_valid[req_merge_mshr] && mshr_load[req_merge_mshr]
      && mshr_count[req_merge_mshr] < (TARGET_W + 1)'(TARGETS))
  else $error("merge into MSHR %0d that cannot take it", req_merge_mshr);

  // At most one installing MSHR per line, and no line twice in a set
  logic line_twice;
  logic tag_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int a = 0; a < L1_MSHRS; a++) begin
      for (int b = a + 1; b < L1_MSHRS; b++) begin
        if (mshr_valid[a] && mshr_valid[b] && mshr_load[a] && mshr_load[b] && !mshr_no_install[a]
            && !mshr_no_install[b] && mshr_line[a] == mshr_line[b]) begin
          line_twice = 1'b1;
        end
      end
    end
    tag_twice = 1'b0;
    for (int s = 0; s < SETS; s++) begin
      for (int a = 0; a < L1_WAYS; a++) begin
        for (int b = a + 1; b < L1_WAYS; b++) begin
          if (tag_valid[s][a] && tag_valid[s][b] && tag_value[s][a] == tag_value[s][b]) begin
            tag_twice = 1'b1;
          end
        end
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !line_twice)
  else $error("two MSHRs install one line");

  assert property (@(posedge clk) disable iff (!rst_n) !tag_twice)
  else $error("one line valid in two ways");

endmodule

bind aby_l1d_mshr aby_l1d_mshr_checker u_checker (.*);
