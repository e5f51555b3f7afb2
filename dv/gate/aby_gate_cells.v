// Sequential ASAP7 cells for zero-delay gate-level simulation.
// The platform models these cells with sequential UDPs, which Verilator
// rejects, and clocks them through the delayed_* nets of $setuphold, which
// Icarus leaves undriven. We model every flop, latch and clock gate here and
// take the combinational cells from the platform as they are.

// Rising-edge flops
module DFFHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

// Falling-edge flops
module DFFLQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @(negedge CLK) Q <= D;
endmodule

// Flop with asynchronous reset and set, both active low
module DFFASRHQNx1_ASAP7_75t_R (
  output reg QN,
  input      D,
  input      RESETN,
  input      SETN,
  input      CLK
);
  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!RESETN) QN <= 1'b1;
    else if (!SETN) QN <= 1'b0;
    else QN <= ~D;
  end
endmodule

// Latches, transparent while the clock is high (DHL) or low (DLL)
module DHLx1_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @* if (CLK) Q = D;
endmodule

module DHLx2_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @* if (CLK) Q = D;
endmodule

module DHLx3_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @* if (CLK) Q = D;
endmodule

module DLLx1_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @* if (!CLK) Q = D;
endmodule

module DLLx2_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @* if (!CLK) Q = D;
endmodule

module DLLx3_ASAP7_75t_R (
  output reg Q,
  input      D,
  input      CLK
);
  always @* if (!CLK) Q = D;
endmodule

// Clock gate: enable latched while the clock is low
module ICGx1_ASAP7_75t_R (
  output GCLK,
  input  ENA,
  input  SE,
  input  CLK
);
  reg enable;

  always @* if (!CLK) enable = ENA | SE;

  assign GCLK = CLK & enable;
endmodule
