// Round-robin arbiter for one I-cache data bank. The search starts just above
// the last grant, so a request that stays up is served within REQUESTERS grants.
module aby_fetch_arbiter #(
    parameter int unsigned REQUESTERS = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [        REQUESTERS-1:0] request,
    input  logic                          enable,
    output logic                          grant_valid,
    output logic [        REQUESTERS-1:0] grant,
    output logic [$clog2(REQUESTERS)-1:0] grant_index
);

  localparam int unsigned INDEX_W = $clog2(REQUESTERS);

  // Lowest set bit of the requests above the last grant, placed below all
  // requests. One add finds it, so both searches share a single carry tree
  // and no priority chain or second-level select is built.
  logic [REQUESTERS-1:0] above_last;
  logic [2*REQUESTERS-1:0] doubled;
  logic [2*REQUESTERS-1:0] lowest;
  logic [REQUESTERS-1:0] winner;

  assign doubled = {request, request & above_last};
  assign lowest  = doubled & (~doubled + 1'b1);
  assign winner  = lowest[REQUESTERS-1:0] | lowest[2*REQUESTERS-1:REQUESTERS];
  assign grant   = enable ? winner : '0;

  // Index bits as OR trees over the one-hot winner
  always_comb begin
    for (int bit_index = 0; bit_index < INDEX_W; bit_index++) begin
      logic [REQUESTERS-1:0] positions;
      for (int i = 0; i < REQUESTERS; i++) begin
        positions[i] = i[bit_index];
      end
      grant_index[bit_index] = |(winner & positions);
    end
  end

  assign grant_valid = enable && (request != '0);

  // Thermometer of the positions above the last grant
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      above_last <= '1;
    end else if (grant_valid) begin
      above_last <= ~((grant << 1) - 1'b1);
    end
  end

endmodule
