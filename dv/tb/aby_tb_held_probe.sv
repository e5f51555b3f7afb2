// Global loads of the load-store unit's return path and how many left through the held result
// register, bound into aby_lsu_return
module aby_tb_held_probe
  import aby_pkg::*;
  import aby_lsu_pkg::*;
(
  input logic    clk,
  input logic    rst_n,
  input logic    alloc_valid,
  input lsu_op_e alloc_op,
  input logic    alloc_single,
  input logic    hold_take
);

  longint loads;
  longint single;
  longint captured;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loads <= 0;
      single <= 0;
      captured <= 0;
    end else begin
      if (alloc_valid && is_load_op(alloc_op)) loads <= loads + 1;
      if (alloc_valid && alloc_single) single <= single + 1;
      if (hold_take) captured <= captured + 1;
    end
  end

  function automatic void report();
    $display("probe: held loads global=%0d single_line=%0d captured=%0d", loads, single, captured);
  endfunction

endmodule

bind aby_lsu_return aby_tb_held_probe u_tb_held_probe (
  .clk         (clk),
  .rst_n       (rst_n),
  .alloc_valid (alloc_valid),
  .alloc_op    (alloc_op),
  .alloc_single(alloc_single),
  .hold_take   (hold_take)
);
