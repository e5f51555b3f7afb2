// Data of one RFC slot: six warp registers in flops with per-thread writes from
// the four write-back ports (hits) and the four late allocation writes, and an
// entry select for each read port. At most one writer reaches a thread of an
// entry in a cycle, so the write is an AND-OR of the writers.
module aby_rfc_slot_data
  import aby_pkg::*;
#(
    parameter int unsigned ENTRIES = RFC_ENTRIES,
    parameter int unsigned PORTS   = 4,
    parameter int unsigned READS   = 1
) (
    input  logic                                  clk,
    input  logic       [ENTRIES-1:0][  PORTS-1:0] write_port,
    input  warp_data_t [  PORTS-1:0]              write_data,
    input  mask_t      [  PORTS-1:0]              write_threads,
    input  logic       [ENTRIES-1:0][  PORTS-1:0] late_port,
    input  warp_data_t [  PORTS-1:0]              late_data,
    input  mask_t      [  PORTS-1:0]              late_threads,
    input  logic       [  READS-1:0][ENTRIES-1:0] read_select,
    output warp_data_t [  READS-1:0]              read_data
);

  warp_data_t [ENTRIES-1:0] data;

  // Thread enables
  mask_t [ENTRIES-1:0][PORTS-1:0] thread_write;
  mask_t [ENTRIES-1:0][PORTS-1:0] thread_late;
  mask_t [ENTRIES-1:0] thread_hold;

  always_comb begin
    for (int k = 0; k < ENTRIES; k++) begin
      thread_hold[k] = '1;
      for (int p = 0; p < PORTS; p++) begin
        thread_write[k][p] = write_threads[p] & {THREADS{write_port[k][p]}};
        thread_late[k][p] = late_threads[p] & {THREADS{late_port[k][p]}};
        thread_hold[k] = thread_hold[k] & ~thread_write[k][p] & ~thread_late[k][p];
      end
    end
  end

  // Entry writes
  always_ff @(posedge clk) begin
    for (int k = 0; k < ENTRIES; k++) begin
      for (int t = 0; t < THREADS; t++) begin
        logic [31:0] word;
        word = data[k][t] & {32{thread_hold[k][t]}};
        for (int p = 0; p < PORTS; p++) begin
          word = word | (write_data[p][t] & {32{thread_write[k][p][t]}}) |
                 (late_data[p][t] & {32{thread_late[k][p][t]}});
        end
        data[k][t] <= word;
      end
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
