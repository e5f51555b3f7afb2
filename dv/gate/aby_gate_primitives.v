// Sequential cells as UDPs for the Icarus netlist (same behaviour as aby_gate_cells.v)
// Icarus keeps a UDP as one table functor, where an always block costs a thread
// and its code. The edges that load a flop are those of posedge and negedge,
// x edges included, as in the behavioural models.
// ABY_GATE_ZERO_START starts every flop and data latch holding zero instead
// of x (an inverted flop's output at one), for runs that check function
// rather than reset. A clock gate's enable latch loads in the first low phase.
`ifdef ABY_GATE_ZERO_START
`define ABY_GATE_START(q, value) initial q = value;
`else
`define ABY_GATE_START(q, value)
`endif

// Rising-edge flops
primitive aby_gate_dff_rise (q, clk, d);
  output q;
  reg q;
  input clk, d;
  `ABY_GATE_START(q, 1'b0)
  table
    (01) 0 : ? : 0;
    (01) 1 : ? : 1;
    (0x) 0 : ? : 0;
    (0x) 1 : ? : 1;
    (x1) 0 : ? : 0;
    (x1) 1 : ? : 1;
    (10) ? : ? : -;
    (1x) ? : ? : -;
    (x0) ? : ? : -;
     ? (??) : ? : -;
  endtable
endprimitive

primitive aby_gate_dff_rise_inverted (q, clk, d);
  output q;
  reg q;
  input clk, d;
  `ABY_GATE_START(q, 1'b1)
  table
    (01) 0 : ? : 1;
    (01) 1 : ? : 0;
    (0x) 0 : ? : 1;
    (0x) 1 : ? : 0;
    (x1) 0 : ? : 1;
    (x1) 1 : ? : 0;
    (10) ? : ? : -;
    (1x) ? : ? : -;
    (x0) ? : ? : -;
     ? (??) : ? : -;
  endtable
endprimitive

// Falling-edge flops
primitive aby_gate_dff_fall (q, clk, d);
  output q;
  reg q;
  input clk, d;
  `ABY_GATE_START(q, 1'b0)
  table
    (10) 0 : ? : 0;
    (10) 1 : ? : 1;
    (1x) 0 : ? : 0;
    (1x) 1 : ? : 1;
    (x0) 0 : ? : 0;
    (x0) 1 : ? : 1;
    (01) ? : ? : -;
    (0x) ? : ? : -;
    (x1) ? : ? : -;
     ? (??) : ? : -;
  endtable
endprimitive

primitive aby_gate_dff_fall_inverted (q, clk, d);
  output q;
  reg q;
  input clk, d;
  `ABY_GATE_START(q, 1'b1)
  table
    (10) 0 : ? : 1;
    (10) 1 : ? : 0;
    (1x) 0 : ? : 1;
    (1x) 1 : ? : 0;
    (x0) 0 : ? : 1;
    (x0) 1 : ? : 0;
    (01) ? : ? : -;
    (0x) ? : ? : -;
    (x1) ? : ? : -;
     ? (??) : ? : -;
  endtable
endprimitive

// Latches, holding while the enable is low or unknown as "if (CLK)" does
primitive aby_gate_latch_high (q, clk, d);
  output q;
  reg q;
  input clk, d;
  `ABY_GATE_START(q, 1'b0)
  table
    1 0 : ? : 0;
    1 1 : ? : 1;
    0 ? : ? : -;
    x ? : ? : -;
  endtable
endprimitive

primitive aby_gate_latch_low (q, clk, d);
  output q;
  reg q;
  input clk, d;
  `ABY_GATE_START(q, 1'b0)
  table
    0 0 : ? : 0;
    0 1 : ? : 1;
    1 ? : ? : -;
    x ? : ? : -;
  endtable
endprimitive

// Clock-gate enable, latched while the clock is low
primitive aby_gate_icg_enable (q, clk, ena, se);
  output q;
  reg q;
  input clk, ena, se;
  table
    0 1 ? : ? : 1;
    0 ? 1 : ? : 1;
    0 0 0 : ? : 0;
    1 ? ? : ? : -;
    x ? ? : ? : -;
  endtable
endprimitive
