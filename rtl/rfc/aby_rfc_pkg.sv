// Types and helpers shared by the parts of the register file cache
package aby_rfc_pkg;
  import aby_pkg::*;

  localparam int unsigned RFC_ENTRY_W = $clog2(RFC_ENTRIES);
  localparam int unsigned RFC_PORTS = 4;
  localparam int unsigned RFC_SOURCES = 3;
  localparam int unsigned RFC_WRITES = 2;
  localparam int unsigned RFC_COUNT_BITS = 12;
  localparam int unsigned RFC_COUNT_W = 4;

  // Issue lanes with a read port for a third source. Slot 0 of the large
  // build issues no FMA, and its one three-source instruction (AMOCAS, whose
  // third source is its destination) writes that entry back and reads the MRF.
  localparam logic [ISSUE_W-1:0] RFC_THIRD_READ = (ISSUE_W == 1) ? '1 : ISSUE_W'(2);

  typedef logic [RFC_ENTRY_W-1:0] rfc_entry_t;
  typedef logic [RFC_ENTRIES-1:0] rfc_entry_mask_t;

  // A write-back port's result as the W stage sees it
  typedef struct packed {
    warp_t warp;
    seq_t seq;
    mask_t mask;
    reg_t rd;
    logic rd_en;
    logic wr_en;
    logic fma_acc;
    logic global_load;
    beat_t beat;
    logic last;
    logic long_done;
    lane_data_t data;
  } rfc_result_t;

  // What a write-back port does with its result
  typedef enum logic [1:0] {
    WB_NONE,
    WB_HIT,
    WB_ALLOC,
    WB_DIRECT
  } rfc_wb_kind_e;

  function automatic rfc_entry_t rfc_lowest_entry(rfc_entry_mask_t entries);
    rfc_entry_t index;
    index = '0;
    for (int e = RFC_ENTRIES - 1; e >= 0; e--) begin
      if (entries[e]) begin
        index = rfc_entry_t'(e);
      end
    end
    return index;
  endfunction

  function automatic rfc_entry_t rfc_entry_index(rfc_entry_mask_t onehot);
    rfc_entry_t index;
    index = '0;
    for (int e = 0; e < RFC_ENTRIES; e++) begin
      index = index | (onehot[e] ? rfc_entry_t'(e) : '0);
    end
    return index;
  endfunction

  // Population count as a tree of three-bit sums, to keep the counts shallow
  function automatic logic [RFC_COUNT_W-1:0] rfc_count_ones(logic [RFC_COUNT_BITS-1:0] bits);
    logic [3:0][1:0] triple;
    for (int g = 0; g < 4; g++) begin
      triple[g] = 2'(bits[3*g]) + 2'(bits[3*g+1]) + 2'(bits[3*g+2]);
    end
    return (RFC_COUNT_W'(triple[0]) + RFC_COUNT_W'(triple[1])) +
           (RFC_COUNT_W'(triple[2]) + RFC_COUNT_W'(triple[3]));
  endfunction

endpackage
