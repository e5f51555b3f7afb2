// Handshake invariants of an RFC write-back input buffer
module aby_rfc_wb_buffer_checker #(
    parameter int unsigned PLACES = 3
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      push,
    input logic                      take,
    input logic                      head_valid,
    input logic [$clog2(PLACES)-1:0] write_place,
    input logic [$clog2(PLACES)-1:0] read_place,
    input logic [        PLACES-1:0] held_valid
);

  assert property (@(posedge clk) disable iff (!rst_n) push |-> !held_valid[write_place])
  else $error("aby_rfc_wb_buffer: push onto a held place");

  assert property (@(posedge clk) disable iff (!rst_n) take |-> head_valid)
  else $error("aby_rfc_wb_buffer: take from an empty buffer");

  // Places fill and drain in order, so an empty head means an empty buffer
  assert property (@(posedge clk) disable iff (!rst_n) !head_valid |-> held_valid == '0)
  else $error("aby_rfc_wb_buffer: result held behind an empty head");

  assert property (@(posedge clk) disable iff (!rst_n)
    (held_valid == '0 || held_valid == '1) |-> write_place == read_place)
  else $error("aby_rfc_wb_buffer: places out of step with the fill state");

endmodule

bind aby_rfc_wb_buffer aby_rfc_wb_buffer_checker #(
    .PLACES(PLACES)
) u_checker (
    .clk        (clk),
    .rst_n      (rst_n),
    .push       (push),
    .take       (take),
    .head_valid (head_valid),
    .write_place(write_place),
    .read_place (read_place),
    .held_valid (held_valid)
);
