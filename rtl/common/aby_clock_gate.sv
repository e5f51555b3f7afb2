// Clock gate wrapper: enable latched while the clock is low. Synthesis for
// ASAP7 (ABY_ASAP7) uses the library's integrated clock gate.
module aby_clock_gate (
  input  logic clk,
  input  logic en,
  input  logic test_en,
  output logic gclk
);

`ifdef ABY_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
    .CLK  (clk),
    .ENA  (en),
    .SE   (test_en),
    .GCLK (gclk)
  );
`else
  logic en_latched;

  always_latch begin
    if (!clk) begin
      en_latched = en || test_en;
    end
  end

  assign gclk = clk && en_latched;
`endif

endmodule
