// Data of one RFC slot: six warp registers in flops, the per-thread writes of
// the four write-back ports and one AND-OR read per read port. A read port
// whose select is all zero returns zero, so the slots are combined with an OR.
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
    input  warp_data_t [  PORTS-1:0]              write_mask,
    input  logic       [  READS-1:0][ENTRIES-1:0] read_select,
    output warp_data_t [  READS-1:0]              read_data
);

  warp_data_t [ENTRIES-1:0] data;

  always_ff @(posedge clk) begin
    for (int k = 0; k < ENTRIES; k++) begin
      for (int p = 0; p < PORTS; p++) begin
        if (write_port[k][p]) begin
          data[k] <= (data[k] & ~write_mask[p]) | (write_data[p] & write_mask[p]);
        end
      end
    end
  end

  always_comb begin
    for (int r = 0; r < READS; r++) begin
      read_data[r] = '0;
      for (int k = 0; k < ENTRIES; k++) begin
        read_data[r] = read_data[r] | (data[k] & {$bits(warp_data_t) {read_select[r][k]}});
      end
    end
  end

endmodule
