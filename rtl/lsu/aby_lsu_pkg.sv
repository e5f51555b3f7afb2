// Types and helpers shared by the load-store unit's modules
package aby_lsu_pkg;
  import aby_pkg::*;

  localparam int unsigned LSU_TAGS = 32;
  localparam int unsigned LSU_TAG_W = $clog2(LSU_TAGS);

  // Instruction with its per-thread addresses and store data
  typedef struct packed {
    issue_t inst;
    warp_data_t addr;
    warp_data_t data;
    warp_data_t data2;
  } mem_inst_t;

  // Completion of a global instruction
  typedef struct packed {
    warp_t warp;
    seq_t seq;
    logic [31:0] pc;
    mask_t mask;
    reg_t rd;
    logic rd_en;
    logic rd_fp;
  } done_t;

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
