// Types and helpers shared by the load-store unit's modules
package aby_lsu_pkg;
  import aby_pkg::*;

  localparam int unsigned LSU_TAGS = 64;
  localparam int unsigned LSU_TAG_W = $clog2(LSU_TAGS);
  localparam int unsigned SHARED_QUEUE_DEPTH = 4;
  localparam int unsigned GLOBAL_QUEUE_DEPTH = 4;
  localparam int unsigned RESULT_ENTRIES = 4;
  localparam int unsigned RESULT_W = $clog2(RESULT_ENTRIES);
  localparam int unsigned SMEM_WORD_W = $clog2(SMEM_BYTES / 4);

  typedef logic [LSU_TAG_W-1:0] lsu_tag_t;
  typedef logic [RESULT_W-1:0] result_index_t;
  typedef logic [THREADS-1:0][SMEM_WORD_W-1:0] smem_words_t;
  typedef logic [THREADS-1:0][1:0] lane_bytes_t;

  // Instruction with its per-thread addresses and store data
  typedef struct packed {
    issue_t inst;
    warp_data_t addr;
    warp_data_t data;
    warp_data_t data2;
  } mem_inst_t;

  // Completion of an instruction
  typedef struct packed {
    warp_t warp;
    seq_t seq;
    logic [31:0] pc;
    mask_t mask;
    reg_t rd;
    logic rd_en;
    logic rd_fp;
  } done_t;

  // Shared queue entry. An entry without lanes accesses nothing and only completes.
  typedef struct packed {
    done_t done;
    lsu_op_e op;
    logic done_long;
    logic has_data;
    logic to_return;
    lsu_tag_t tag;
    mask_t lanes;
    smem_words_t word;
    lane_bytes_t byte_offset;
    warp_data_t data;
    warp_data_t data2;
  } shared_entry_t;

  // Global queue entry with its first line worked out at Q
  typedef struct packed {
    dmem_kind_e kind;
    lsu_op_e op;
    warp_t warp;
    lsu_tag_t tag;
    mask_t lanes;
    logic [LINE_ADDR_W-1:0] first_line;
    mask_t first_mask;
    logic first_last;
    warp_data_t addr;
    warp_data_t data;
    warp_data_t data2;
  } global_entry_t;

  localparam int unsigned THREAD_W = $clog2(THREADS);

  // Lowest set bit of a thread mask as a one-hot mask, with a log-depth prefix OR
  function automatic mask_t first_thread(mask_t bits);
    mask_t below;
    below = bits << 1;
    for (int span = 1; span < THREADS; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  // Thread number of a one-hot mask, an OR tree per bit
  function automatic logic [THREAD_W-1:0] thread_number(mask_t onehot);
    logic [THREAD_W-1:0] number;
    for (int b = 0; b < THREAD_W; b++) begin
      mask_t select;
      for (int l = 0; l < THREADS; l++) begin
        select[l] = onehot[l] && (((l >> b) & 1) != 0);
      end
      number[b] = |select;
    end
    return number;
  endfunction

  // Line of the lowest lane of a mask and every lane of the mask on that line
  function automatic logic [LINE_ADDR_W-1:0] lead_line(mask_t lanes, warp_data_t addr);
    mask_t lead;
    logic [LINE_ADDR_W-1:0] line;
    lead = first_thread(lanes);
    for (int n = 0; n < LINE_ADDR_W; n++) begin
      mask_t bits;
      for (int i = 0; i < THREADS; i++) begin
        bits[i] = lead[i] && addr[i][LINE_OFF_W+n];
      end
      line[n] = |bits;
    end
    return line;
  endfunction

  function automatic mask_t lanes_on_line(mask_t lanes, warp_data_t addr, logic [LINE_ADDR_W-1:0] line);
    mask_t on_line;
    for (int i = 0; i < THREADS; i++) begin
      on_line[i] = lanes[i] && (addr[i][31:LINE_OFF_W] == line);
    end
    return on_line;
  endfunction

  function automatic logic is_load_op(lsu_op_e op);
    return (op == LSU_LB) || (op == LSU_LH) || (op == LSU_LW) || (op == LSU_LBU) || (op == LSU_LHU);
  endfunction

  function automatic logic is_store_op(lsu_op_e op);
    return (op == LSU_SB) || (op == LSU_SH) || (op == LSU_SW);
  endfunction

  // Byte or halfword of a loaded word, sign- or zero-extended
  function automatic word_t extract_load(lsu_op_e op, word_t value, logic [1:0] offset);
    logic [ 7:0] byte_value;
    logic [15:0] half_value;
    byte_value = value[offset*8+:8];
    half_value = value[offset[1]*16+:16];
    unique case (op)
      LSU_LB:  return {{24{byte_value[7]}}, byte_value};
      LSU_LBU: return {24'd0, byte_value};
      LSU_LH:  return {{16{half_value[15]}}, half_value};
      LSU_LHU: return {16'd0, half_value};
      default: return value;
    endcase
  endfunction

endpackage
