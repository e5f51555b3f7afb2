// RAM accesses of the main register file, counted at the RAM wrapper ports

package aby_tb_count_pkg;
  longint mrf_macro_reads;
  longint mrf_macro_writes;
  bit     debug_halted;

  function automatic void clear();
    mrf_macro_reads  = 0;
    mrf_macro_writes = 0;
    debug_halted     = 0;
  endfunction

  // Reads while the SM is halted are the host's debug reads, which no counter counts
  function automatic void add_mrf(input bit read, input bit write);
    if (read && !debug_halted) mrf_macro_reads++;
    if (write) mrf_macro_writes++;
  endfunction
endpackage

// Bound into every RAM wrapper; only the instances inside the main register file count
module aby_tb_sram_count (
  input logic clk,
  input logic en,
  input logic we
);
  bit in_mrf;

  initial begin
    string path;
    path   = $sformatf("%m");
    in_mrf = 0;
    for (int i = 0; i + 5 <= path.len(); i++) if (path.substr(i, i + 4) == "u_mrf") in_mrf = 1;
  end

  always_ff @(posedge clk) begin
    if (in_mrf && en) aby_tb_count_pkg::add_mrf(!we, we);
  end
endmodule

bind aby_sram_1p aby_tb_sram_count u_tb_sram_count (
  .clk(clk),
  .en (en),
  .we (we)
);
