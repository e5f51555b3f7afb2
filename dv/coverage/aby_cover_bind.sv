// Cover points of the memory side, bound in the coverage builds only

// Shared accesses with every lane on one bank and different words
module aby_smem_cover #(
    parameter int unsigned THREADS = 32,
    parameter int unsigned BANK_W = 5,
    parameter int unsigned WORD_ADDR_W = 14
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                start_valid,
    input logic [THREADS-1:0]                  start_mask,
    input logic [THREADS-1:0][WORD_ADDR_W-1:0] start_word
);

  logic one_bank;
  logic conflict;

  always_comb begin
    one_bank = start_valid && (&start_mask);
    conflict = 1'b0;
    for (int t = 1; t < THREADS; t++) begin
      if (start_word[t][BANK_W-1:0] != start_word[0][BANK_W-1:0]) begin
        one_bank = 1'b0;
      end
      if (start_word[t] != start_word[0]) begin
        conflict = 1'b1;
      end
    end
  end

  covergroup smem_cover @(posedge clk);
    option.per_instance = 0;
    one_smem_bank: coverpoint conflict iff (rst_n && one_bank) {bins hit = {1'b1};}
  endgroup

  smem_cover cover_smem = new();

endmodule

// Reads outstanding on the AXI master when reset is asserted
module aby_axi_cover #(
    parameter int unsigned L1_MSHRS = 64
) (
    input logic clk,
    input logic rst_n,
    input logic arvalid,
    input logic arready,
    input logic rvalid,
    input logic rready,
    input logic rlast
);

  logic [7:0] outstanding;
  logic       rst_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + 8'(arvalid && arready) - 8'(rvalid && rready && rlast);
    end
  end

  covergroup axi_cover @(posedge clk);
    option.per_instance = 0;
    reset_reads: coverpoint outstanding iff (!rst_n && rst_q) {
      bins all_mshrs = {L1_MSHRS};
      bins some = {[1 : L1_MSHRS - 1]};
    }
  endgroup

  axi_cover cover_axi = new();

endmodule

bind aby_lsu_smem aby_smem_cover #(
    .THREADS    (THREADS),
    .BANK_W     (BANK_W),
    .WORD_ADDR_W(SMEM_WORD_W)
) u_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .start_valid(alloc),
    .start_mask (head.lanes),
    .start_word (head.word)
);

bind aby_l1d aby_axi_cover #(
    .L1_MSHRS(L1_MSHRS)
) u_cover (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(m_axi_arvalid),
    .arready(m_axi_arready),
    .rvalid (m_axi_rvalid),
    .rready (m_axi_rready),
    .rlast  (m_axi_rlast)
);
