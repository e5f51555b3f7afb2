// Round-robin arbiter for one I-cache data bank. The search starts just above
// the last grant, so a request that stays up is served within REQUESTERS grants.
// Urgent requests go ahead of the rest.
module aby_fetch_arbiter #(
    parameter int unsigned REQUESTERS = 8
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic [        REQUESTERS-1:0] request,
    input  logic [        REQUESTERS-1:0] urgent,
    input  logic                          enable,
    output logic                          grant_valid,
    output logic [        REQUESTERS-1:0] grant,
    output logic [$clog2(REQUESTERS)-1:0] grant_index
);

  localparam int unsigned INDEX_W = $clog2(REQUESTERS);

  // Lowest set bit of the requests above the last grant, placed below all
  // requests. One add finds it, so both searches share a single carry tree
  // and no priority chain or second-level select is built.
  function automatic logic [REQUESTERS-1:0] round_robin(logic [REQUESTERS-1:0] candidates,
                                                        logic [REQUESTERS-1:0] above);
    logic [2*REQUESTERS-1:0] doubled;
    logic [2*REQUESTERS-1:0] lowest;
    doubled = {candidates, candidates & above};
    lowest  = doubled & (~doubled + 1'b1);
    return lowest[REQUESTERS-1:0] | lowest[2*REQUESTERS-1:REQUESTERS];
  endfunction

  // Urgent and ordinary winners are found side by side and chosen at the end,
  // to keep the OR over the urgent requests out of the carry tree's inputs.
  logic [REQUESTERS-1:0] above_last;
  logic [REQUESTERS-1:0] urgent_request;
  logic [REQUESTERS-1:0] urgent_winner;
  logic [REQUESTERS-1:0] ordinary_winner;
  logic any_urgent;
  logic [REQUESTERS-1:0] winner;

  assign urgent_request = request & urgent;
  assign any_urgent = urgent_request != '0;
  assign urgent_winner = round_robin(urgent_request, above_last);
  assign ordinary_winner = round_robin(request, above_last);
  assign winner = any_urgent ? urgent_winner : ordinary_winner;
  assign grant = enable ? winner : '0;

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
