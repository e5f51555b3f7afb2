// Oldest requester under an age matrix
module aby_sched_oldest #(
    parameter int unsigned N = 8
) (
    input  logic [N-1:0][N-1:0] older_than,
    input  logic [N-1:0]        request,
    output logic [N-1:0]        grant
);

  always_comb begin
    for (int i = 0; i < N; i++) begin
      grant[i] = request[i] && ((request & older_than[i]) == '0);
    end
  end

endmodule
