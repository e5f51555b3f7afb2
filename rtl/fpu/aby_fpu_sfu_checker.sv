// Buffer and stall assertions of aby_fpu_sfu, bound into it
module aby_fpu_sfu_checker
  import aby_pkg::*;
#(
    parameter int unsigned MAX_BEATS = 4
) (
    input logic       clk,
    input logic       rst_n,
    input logic       start,
    input logic       ready,
    input logic       take,
    input logic       done,
    input logic       advance,
    input logic       leave,
    input logic       write_full,
    input logic [3:0] held
);

  // Beats come only when there is room, and leave only when done
  assert property (@(posedge clk) disable iff (!rst_n) start |-> ready)
  else $error("SFU beat started without room");

  assert property (@(posedge clk) disable iff (!rst_n) take |-> done)
  else $error("SFU result taken before it was done");

  assert property (@(posedge clk) disable iff (!rst_n) held <= 4'(MAX_BEATS))
  else $error("SFU holds more beats than allowed");

  // A result never lands on an entry still waiting to be taken
  assert property (@(posedge clk) disable iff (!rst_n) leave |-> !write_full)
  else $error("SFU result overwrote a waiting entry");

  // The lanes stall only for a full result buffer, and resume once it drains
  assert property (@(posedge clk) disable iff (!rst_n) !advance |-> write_full)
  else $error("SFU lanes stalled without a full result entry");

  assert property (@(posedge clk) !rst_n |-> !ready)
  else $error("SFU ready during reset");

endmodule

bind aby_fpu_sfu aby_fpu_sfu_checker #(
    .MAX_BEATS(MAX_BEATS)
) u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .start     (start),
    .ready     (ready),
    .take      (take),
    .done      (done),
    .advance   (advance),
    .leave     (leave),
    .write_full(out_full[out_write]),
    .held      (4'(held))
);
