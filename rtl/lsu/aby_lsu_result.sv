// Result entries of the shared-memory pipeline. P allocates an entry at the
// first pass of an instruction, D writes the lanes of each pass into it, and
// the last pass commits it. Committed entries leave in allocation order,
// either to write-back or to the return path.
module aby_lsu_result
  import aby_pkg::*;
  import aby_lsu_pkg::*;
#(
    localparam int unsigned COUNT_W = $clog2(RESULT_ENTRIES + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic          alloc,
    input  shared_entry_t alloc_entry,
    output logic          free,
    output result_index_t next,

    input logic          write_valid,
    input result_index_t write_index,
    input mask_t         write_mask,
    input warp_data_t    write_data,
    input logic          commit,

    output logic       out_valid,
    output done_t      out_done,
    output logic       out_long,
    output logic       out_has_data,
    output logic       out_to_return,
    output lsu_tag_t   out_tag,
    output mask_t      out_lanes,
    output warp_data_t out_data,
    input  logic       out_pop
);

  typedef struct packed {
    done_t done;
    logic done_long;
    logic has_data;
    logic to_return;
    lsu_tag_t tag;
    mask_t lanes;
  } result_info_t;

  result_info_t [RESULT_ENTRIES-1:0] info;
  warp_data_t [RESULT_ENTRIES-1:0] data;
  logic [RESULT_ENTRIES-1:0] committed;
  result_index_t out_index;
  logic [COUNT_W-1:0] used;

  // Allocation in order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next <= '0;
      out_index <= '0;
      used <= '0;
      committed <= '0;
    end else begin
      if (alloc) begin
        next <= next + 1'b1;
      end
      if (out_pop) begin
        out_index <= out_index + 1'b1;
      end
      used <= used + COUNT_W'(alloc) - COUNT_W'(out_pop);
      for (int e = 0; e < RESULT_ENTRIES; e++) begin
        if (commit && write_index == result_index_t'(e)) begin
          committed[e] <= 1'b1;
        end else if (out_pop && out_index == result_index_t'(e)) begin
          committed[e] <= 1'b0;
        end
      end
    end
  end

  assign free = int'(used) < RESULT_ENTRIES;

  always_ff @(posedge clk) begin
    if (alloc) begin
      info[next] <= '{
          done: alloc_entry.done,
          done_long: alloc_entry.done_long,
          has_data: alloc_entry.has_data,
          to_return: alloc_entry.to_return,
          tag: alloc_entry.tag,
          lanes: alloc_entry.lanes
      };
    end
  end

  // Lanes of each pass
  for (genvar e = 0; e < RESULT_ENTRIES; e++) begin : g_entry
    always_ff @(posedge clk) begin
      for (int i = 0; i < THREADS; i++) begin
        if (write_valid && write_index == result_index_t'(e) && write_mask[i]) begin
          data[e][i] <= write_data[i];
        end
      end
    end
  end

  // Oldest entry
  assign out_valid = committed[out_index];
  assign out_done = info[out_index].done;
  assign out_long = info[out_index].done_long;
  assign out_has_data = info[out_index].has_data;
  assign out_to_return = info[out_index].to_return;
  assign out_tag = info[out_index].tag;
  assign out_lanes = info[out_index].lanes;
  assign out_data = data[out_index];

endmodule
