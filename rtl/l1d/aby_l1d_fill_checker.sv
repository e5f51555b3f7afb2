// Fill buffer assertions, bound into aby_l1d_fill
module aby_l1d_fill_checker
  import aby_pkg::*;
#(
    parameter int unsigned DIRECT_DEPTH = 8,
    parameter int unsigned DIRECT_WAIT = 16,
    localparam int unsigned MSHR_W = $clog2(L1_MSHRS),
    localparam int unsigned FILL_BUFFERS = L1_FILL_BUFFERS,
    localparam int unsigned FB_W = $clog2(FILL_BUFFERS),
    localparam int unsigned SEGMENTS = LINE_WORDS / (L1_READ_BYTES / 4),
    localparam int unsigned SEG_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                r_beat,
    input logic                                r_direct,
    input logic                                direct_write,
    input logic                                direct_full,
    input logic [DIRECT_DEPTH-1:0]             direct_valid,
    input logic                                r_fb_new,
    input logic [        FB_W-1:0]             r_fb_free,
    input logic                                install_write,
    input logic                                install_found,
    input logic [       SEG_W-1:0]             install_seg,
    input logic [FILL_BUFFERS-1:0]             fb_busy,
    input logic [FILL_BUFFERS-1:0][MSHR_W-1:0] fb_owner,
    input logic [    L1_MSHRS-1:0]             mshr_load,
    input logic [    L1_MSHRS-1:0]             mshr_has_fb,
    input logic [    L1_MSHRS-1:0][  FB_W-1:0] mshr_fb
);

  // A new buffer is free, and a busy one points back at its owner
  assert property (@(posedge clk) disable iff (!rst_n) r_fb_new |-> !fb_busy[r_fb_free])
  else $error("fill buffer %0d claimed twice", r_fb_free);

  for (genvar f = 0; f < FILL_BUFFERS; f++) begin : g_buffer
    assert property (@(posedge clk) disable iff (!rst_n)
      fb_busy[f] |-> mshr_load[fb_owner[f]] && mshr_has_fb[fb_owner[f]] && mshr_fb[fb_owner[f]] == FB_W'(f))
    else $error("fill buffer %0d and MSHR %0d disagree", f, fb_owner[f]);
  end

  // The array port has one writer a cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(install_write && direct_write))
  else $error("install and direct beat in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n) r_direct |-> r_beat)
  else $error("direct write without a beat");

  // A direct beat always finds room in the queue
  assert property (@(posedge clk) disable iff (!rst_n) r_direct |-> !direct_full)
  else $error("direct beat taken into a full queue");

  // Every queued beat reaches the array in bounded time, since a head beat
  // waits at most DIRECT_WAIT cycles before it takes the port
  localparam int unsigned DIRECT_BOUND = DIRECT_DEPTH * (DIRECT_WAIT + 1);

  int unsigned direct_age[DIRECT_DEPTH];

  for (genvar e = 0; e < DIRECT_DEPTH; e++) begin : g_direct
    always_ff @(posedge clk) begin
      if (!rst_n || !direct_valid[e]) begin
        direct_age[e] <= 0;
      end else begin
        direct_age[e] <= direct_age[e] + 1;
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) direct_age[e] <= DIRECT_BOUND)
    else $error("direct beat in entry %0d waited %0d cycles", e, direct_age[e]);
  end

  // A multi-segment install runs to its end
  assert property (@(posedge clk) disable iff (!rst_n) install_seg != '0 |-> install_found)
  else $error("install lost its buffer part way");

endmodule

bind aby_l1d_fill aby_l1d_fill_checker #(
    .DIRECT_DEPTH(DIRECT_DEPTH),
    .DIRECT_WAIT (DIRECT_WAIT)
) u_checker (
    .*
);
