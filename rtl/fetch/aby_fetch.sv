// Placeholder for aby_fetch: ports only, outputs tied off until the unit is built
module aby_fetch
  import aby_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  aby_ctx_if.fetch ctx,
  aby_launch_if.sink launch,
  aby_ibuf_if.fetch ibuf,
  aby_redirect_if.fetch redirect,
  aby_ifill_if.fetch ifill,
  aby_debug_if.fetch dbg
);

  assign ctx.icache_idle = '0;
  assign ibuf.head_valid = '0;
  assign ibuf.head = '0;
  assign ifill.req_valid = '0;
  assign ifill.req_line = '0;
  assign dbg.pc = '0;

endmodule
