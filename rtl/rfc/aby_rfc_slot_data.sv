// Data of one RFC slot: six warp registers in flops, written a cycle after W
// through one registered path per write-back port, and an entry select for
// each read port. At most one port writes an entry in a cycle, so an entry's
// input is an AND-OR of the ports. Each thread of an entry sits behind its own
// clock gate, which opens only for a write of that thread, so no flop needs a
// hold path.
module aby_rfc_slot_data
  import aby_pkg::*;
#(
    parameter int unsigned ENTRIES = RFC_ENTRIES,
    parameter int unsigned PORTS   = 4,
    parameter int unsigned READS   = 1
) (
    input  logic                                  clk,
    input  logic       [ENTRIES-1:0][  PORTS-1:0] write_port,
    input  lane_data_t [  PORTS-1:0]              write_data,
    input  mask_t      [  PORTS-1:0]              write_threads,
    input  logic       [  READS-1:0][ENTRIES-1:0] read_select,
    output warp_data_t [  READS-1:0]              read_data
);

  warp_data_t [ENTRIES-1:0] data;

  for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
    // The port's lane data serves every beat, and the thread mask picks the beat
    warp_data_t entry_input;
    mask_t thread_enable;

    always_comb begin
      entry_input = '0;
      thread_enable = '0;
      for (int p = 0; p < PORTS; p++) begin
        entry_input = entry_input | ({BEATS{write_data[p]}} & {$bits(warp_data_t){write_port[k][p]}});
        thread_enable = thread_enable | (write_threads[p] & {THREADS{write_port[k][p]}});
      end
    end

    for (genvar t = 0; t < THREADS; t++) begin : g_thread
      logic thread_clk;
      logic [31:0] word;

      aby_clock_gate u_gate (
          .clk    (clk),
          .en     (thread_enable[t]),
          .test_en(1'b0),
          .gclk   (thread_clk)
      );

      always_ff @(posedge thread_clk) begin
        word <= entry_input[t];
      end

      assign data[k][t] = word;
    end
  end

  // Entry select per read port
  always_comb begin
    for (int r = 0; r < READS; r++) begin
      read_data[r] = '0;
      for (int k = 0; k < ENTRIES; k++) begin
        read_data[r] = read_data[r] | (data[k] & {$bits(warp_data_t) {read_select[r][k]}});
      end
    end
  end

endmodule
