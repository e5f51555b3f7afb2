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

  // Requests above the last grant win over the rest
  logic [REQUESTERS-1:0] above_last;
  logic [REQUESTERS-1:0] masked;
  logic [REQUESTERS-1:0] pick_from;

  assign masked = request & above_last;
  assign pick_from = (masked != '0) ? masked : request;

  // Lowest set bit
  always_comb begin
    grant = '0;
    grant_index = '0;
    for (int i = REQUESTERS - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        grant = '0;
        grant[i] = 1'b1;
        grant_index = INDEX_W'(i);
      end
    end
    if (!enable) begin
      grant = '0;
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
