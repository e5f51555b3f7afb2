// Shared memory: word-interleaved banks served one word per bank per pass.
// Each pass takes the lowest pending lane of every bank and every other lane
// on the same word (a broadcast), the rest replay in later passes. Byte and
// halfword stores and atomics read, modify and write the bank over two cycles,
// and atomics serve one lane per bank per pass so lanes apply in lane order.
module aby_lsu_smem
  import aby_pkg::*;
  import aby_lsu_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(SMEM_BANKS),
    localparam int unsigned ROWS = SMEM_BYTES / 4 / SMEM_BANKS,
    localparam int unsigned ROW_W = $clog2(ROWS),
    localparam int unsigned WORD_ADDR_W = BANK_W + ROW_W
) (
    input logic clk,
    input logic rst_n,

    input  logic                                      start_valid,
    input  lsu_op_e                                   start_op,
    input  mask_t                                     start_mask,
    input  logic       [THREADS-1:0][WORD_ADDR_W-1:0] start_word,
    input  logic       [THREADS-1:0][            1:0] start_byte,
    input  warp_data_t                                start_data,
    input  warp_data_t                                start_data2,
    output logic                                      idle,

    output logic       done,
    output warp_data_t result,
    output logic       replay
);

  typedef enum logic [2:0] {
    SMEM_IDLE,
    SMEM_PASS,
    SMEM_MODIFY,
    SMEM_FINISH,
    SMEM_DONE
  } smem_e;

  smem_e state;
  lsu_op_e op;
  mask_t pending;
  logic [THREADS-1:0][WORD_ADDR_W-1:0] lane_word;
  logic [THREADS-1:0][1:0] lane_byte;
  warp_data_t operand;
  warp_data_t operand2;

  logic is_load;
  logic is_word_store;
  logic is_atomic;
  logic is_rmw;

  assign is_load = is_load_op(op);
  assign is_word_store = (op == LSU_SW);
  assign is_atomic = !is_load && !is_store_op(op);
  assign is_rmw = !is_load && !is_word_store;

  // Leaders and broadcast groups of this pass
  logic [THREADS-1:0] leader;
  logic [THREADS-1:0] served;
  logic [THREADS-1:0][BANK_W-1:0] lane_bank;

  always_comb begin
    for (int i = 0; i < THREADS; i++) begin
      lane_bank[i] = lane_word[i][BANK_W-1:0];
    end
    for (int i = 0; i < THREADS; i++) begin
      leader[i] = pending[i];
      for (int j = 0; j < i; j++) begin
        if (pending[j] && lane_bank[j] == lane_bank[i]) begin
          leader[i] = 1'b0;
        end
      end
    end
    for (int i = 0; i < THREADS; i++) begin
      served[i] = leader[i];
      if (!is_atomic) begin
        for (int j = 0; j < THREADS; j++) begin
          if (leader[j] && pending[i] && lane_word[j] == lane_word[i]) begin
            served[i] = 1'b1;
          end
        end
      end
    end
  end

  // Bank rows and write data
  logic [SMEM_BANKS-1:0] bank_used;
  logic [SMEM_BANKS-1:0][ROW_W-1:0] bank_row;
  logic [SMEM_BANKS-1:0][31:0] bank_store;
  logic [SMEM_BANKS-1:0][31:0] bank_rdata;
  logic [SMEM_BANKS-1:0][31:0] bank_wdata;
  logic [SMEM_BANKS-1:0] bank_en;
  logic bank_we;

  always_comb begin
    bank_used  = '0;
    bank_row   = '0;
    bank_store = '0;
    for (int i = 0; i < THREADS; i++) begin
      if (leader[i]) begin
        bank_used[lane_bank[i]] = 1'b1;
        bank_row[lane_bank[i]]  = lane_word[i][WORD_ADDR_W-1:BANK_W];
      end
    end
    // Highest lane of a group stores last
    for (int i = 0; i < THREADS; i++) begin
      if (served[i]) begin
        bank_store[lane_bank[i]] = operand[i];
      end
    end
  end

  // Modify step of byte, halfword and atomic passes
  logic [THREADS-1:0] modify_served;
  logic [SMEM_BANKS-1:0][ROW_W-1:0] modify_row;
  logic [SMEM_BANKS-1:0] modify_used;
  logic [SMEM_BANKS-1:0][31:0] modify_word;

  function automatic word_t amo(lsu_op_e code, word_t old, word_t a, word_t b);
    unique case (code)
      LSU_AMOSWAP: return a;
      LSU_AMOADD: return old + a;
      LSU_AMOXOR: return old ^ a;
      LSU_AMOAND: return old & a;
      LSU_AMOOR: return old | a;
      LSU_AMOMIN: return ($signed(old) < $signed(a)) ? old : a;
      LSU_AMOMAX: return ($signed(old) > $signed(a)) ? old : a;
      LSU_AMOMINU: return (old < a) ? old : a;
      LSU_AMOMAXU: return (old > a) ? old : a;
      LSU_AMOCAS: return (old == a) ? b : old;
      default: return old;
    endcase
  endfunction

  always_comb begin
    modify_word = bank_rdata;
    for (int i = 0; i < THREADS; i++) begin
      if (modify_served[i]) begin
        if (is_atomic) begin
          // AMOCAS compares with operand2 (rd's old value) and swaps in operand
          modify_word[lane_bank[i]] = amo(op, bank_rdata[lane_bank[i]], (op == LSU_AMOCAS) ?
                                          operand2[i] : operand[i], operand[i]);
        end else if (op == LSU_SB) begin
          modify_word[lane_bank[i]][lane_byte[i]*8+:8] = operand[i][7:0];
        end else begin
          modify_word[lane_bank[i]][lane_byte[i][1]*16+:16] = operand[i][15:0];
        end
      end
    end
  end

  // Bank port
  always_comb begin
    bank_en = '0;
    bank_we = 1'b0;
    bank_wdata = bank_store;
    if (state == SMEM_PASS) begin
      bank_en = bank_used;
      bank_we = is_word_store;
    end else if (state == SMEM_MODIFY) begin
      bank_en = modify_used;
      bank_we = 1'b1;
      bank_wdata = modify_word;
    end
  end

  for (genvar b = 0; b < SMEM_BANKS; b++) begin : g_bank
    aby_sram_1p #(
        .WIDTH(32),
        .DEPTH(ROWS)
    ) u_bank (
        .clk  (clk),
        .en   (bank_en[b]),
        .we   (bank_we),
        .addr ((state == SMEM_MODIFY) ? modify_row[b] : bank_row[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // Load results one cycle after their pass
  logic [THREADS-1:0] read_served;

  always_ff @(posedge clk) begin
    for (int i = 0; i < THREADS; i++) begin
      if (read_served[i]) begin
        result[i] <= extract_load(op, bank_rdata[lane_bank[i]], lane_byte[i]);
      end
      if (state == SMEM_MODIFY && modify_served[i] && is_atomic) begin
        result[i] <= bank_rdata[lane_bank[i]];
      end
    end
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SMEM_IDLE;
      pending <= '0;
      read_served <= '0;
      modify_served <= '0;
    end else begin
      read_served <= '0;
      unique case (state)
        SMEM_IDLE: begin
          if (start_valid) begin
            pending <= start_mask;
            state   <= (start_mask == '0) ? SMEM_FINISH : SMEM_PASS;
          end
        end
        SMEM_PASS: begin
          pending <= pending & ~served;
          if (is_load) begin
            read_served <= served;
          end
          if (is_rmw) begin
            modify_served <= served;
            state <= SMEM_MODIFY;
          end else if ((pending & ~served) == '0) begin
            state <= SMEM_FINISH;
          end
        end
        SMEM_MODIFY: begin
          modify_served <= '0;
          state <= (pending == '0) ? SMEM_FINISH : SMEM_PASS;
        end
        SMEM_FINISH: begin
          state <= SMEM_DONE;
        end
        SMEM_DONE: begin
          state <= SMEM_IDLE;
        end
        default: state <= SMEM_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state == SMEM_IDLE && start_valid) begin
      op <= start_op;
      lane_word <= start_word;
      lane_byte <= start_byte;
      operand <= start_data;
      operand2 <= start_data2;
    end
    if (state == SMEM_PASS) begin
      modify_row  <= bank_row;
      modify_used <= bank_used;
    end
  end

  assign idle   = (state == SMEM_IDLE);
  assign done   = (state == SMEM_DONE);
  assign replay = (state == SMEM_PASS) && ((pending & ~served) != '0);

endmodule
