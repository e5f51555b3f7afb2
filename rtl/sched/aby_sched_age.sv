// Relative age of N entries. A touched entry becomes the youngest, and entries
// touched in the same cycle are ordered by index.
module aby_sched_age #(
    parameter int unsigned N = 8
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [N-1:0]        touch,
    output logic [N-1:0][N-1:0] older_than
);

  // Row i holds the entries that are older than entry i
  logic [N-1:0][N-1:0] lower_index;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      lower_index[i] = (N'(1) << i) - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_than <= lower_index;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (touch[i]) begin
          older_than[i] <= ~touch | (touch & lower_index[i]);
        end else begin
          older_than[i] <= older_than[i] & ~touch;
        end
      end
    end
  end

endmodule
