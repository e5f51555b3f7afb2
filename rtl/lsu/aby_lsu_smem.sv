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
      logic [THREADS-1:0] lower_on_bank;
      for (int j = 0; j < THREADS; j++) begin
        lower_on_bank[j] = (j < i) && pending[j] && (lane_bank[j] == lane_bank[i]);
      end
      leader[i] = pending[i] && !(|lower_on_bank);
    end
    for (int i = 0; i < THREADS; i++) begin
      logic [THREADS-1:0] leader_on_word;
      for (int j = 0; j < THREADS; j++) begin
        leader_on_word[j] = leader[j] && (lane_word[j] == lane_word[i]);
      end
      served[i] = leader[i] || (!is_atomic && pending[i] && (|leader_on_word));
    end
  end

  // Bank rows. A bank has at most one leader, so rows are combined with OR trees.
  logic [SMEM_BANKS-1:0] bank_used;
  logic [SMEM_BANKS-1:0][ROW_W-1:0] bank_row;
  logic [SMEM_BANKS-1:0][31:0] bank_rdata;
  logic [SMEM_BANKS-1:0][31:0] bank_wdata;
  logic [SMEM_BANKS-1:0] bank_en;
  logic bank_we;
  logic [SMEM_BANKS-1:0][THREADS-1:0] bank_leader;
  logic [SMEM_BANKS-1:0][THREADS-1:0] bank_served;

  for (genvar b = 0; b < SMEM_BANKS; b++) begin : g_bank_select
    always_comb begin
      logic [THREADS-1:0][ROW_W-1:0] term;
      for (int i = 0; i < THREADS; i++) begin
        bank_leader[b][i] = leader[i] && (lane_bank[i] == BANK_W'(b));
        bank_served[b][i] = served[i] && (lane_bank[i] == BANK_W'(b));
        term[i] = bank_leader[b][i] ? lane_word[i][WORD_ADDR_W-1:BANK_W] : '0;
      end
      for (int span = THREADS / 2; span >= 1; span = span / 2) begin
        for (int i = 0; i < span; i++) begin
          term[i] = term[2*i] | term[2*i+1];
        end
      end
      bank_row[b] = term[0];
    end

    assign bank_used[b] = |bank_leader[b];
  end

  // Bytes each lane writes in its word
  logic [THREADS-1:0][3:0] lane_enable;
  logic [THREADS-1:0][31:0] lane_value;

  always_comb begin
    for (int i = 0; i < THREADS; i++) begin
      unique case (op)
        LSU_SB: begin
          lane_enable[i] = 4'b0001 << lane_byte[i];
          lane_value[i]  = {4{operand[i][7:0]}};
        end
        LSU_SH: begin
          lane_enable[i] = lane_byte[i][1] ? 4'b1100 : 4'b0011;
          lane_value[i]  = {2{operand[i][15:0]}};
        end
        default: begin
          lane_enable[i] = 4'b1111;
          lane_value[i]  = operand[i];
        end
      endcase
    end
  end

  // Bank word image of the served lanes, the highest lane of each byte last.
  // An atomic pass serves one lane per bank, so this is its operand.
  logic [SMEM_BANKS-1:0][31:0] bank_store;
  logic [SMEM_BANKS-1:0][3:0] bank_strobe;
  logic [SMEM_BANKS-1:0][31:0] bank_operand2;

  for (genvar b = 0; b < SMEM_BANKS; b++) begin : g_bank_image
    for (genvar k = 0; k < 4; k++) begin : g_byte
      always_comb begin
        logic [THREADS-1:0] write;
        logic [THREADS-1:0][7:0] value;
        for (int i = 0; i < THREADS; i++) begin
          write[i] = bank_served[b][i] && lane_enable[i][k];
          value[i] = lane_value[i][k*8+:8];
        end
        for (int span = THREADS / 2; span >= 1; span = span / 2) begin
          for (int i = 0; i < span; i++) begin
            value[i] = write[2*i+1] ? value[2*i+1] : value[2*i];
            write[i] = write[2*i+1] || write[2*i];
          end
        end
        bank_strobe[b][k] = write[0];
        bank_store[b][k*8+:8] = value[0];
      end
    end

    always_comb begin
      logic [THREADS-1:0][31:0] term;
      for (int i = 0; i < THREADS; i++) begin
        term[i] = bank_served[b][i] ? operand2[i] : '0;
      end
      for (int span = THREADS / 2; span >= 1; span = span / 2) begin
        for (int i = 0; i < span; i++) begin
          term[i] = term[2*i] | term[2*i+1];
        end
      end
      bank_operand2[b] = term[0];
    end
  end

  // Modify step of byte, halfword and atomic passes
  logic [THREADS-1:0] modify_served;
  logic [SMEM_BANKS-1:0][ROW_W-1:0] modify_row;
  logic [SMEM_BANKS-1:0] modify_used;
  logic [SMEM_BANKS-1:0][31:0] modify_value;
  logic [SMEM_BANKS-1:0][3:0] modify_strobe;
  logic [SMEM_BANKS-1:0][31:0] modify_value2;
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

  // AMOCAS compares with operand2 (rd's old value) and swaps in operand
  always_comb begin
    for (int b = 0; b < SMEM_BANKS; b++) begin
      if (is_atomic) begin
        modify_word[b] = amo(op, bank_rdata[b], (op == LSU_AMOCAS) ? modify_value2[b] : modify_value[b],
                             modify_value[b]);
      end else begin
        for (int k = 0; k < 4; k++) begin
          modify_word[b][k*8+:8] = modify_strobe[b][k] ? modify_value[b][k*8+:8] : bank_rdata[b][k*8+:8];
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
      modify_row    <= bank_row;
      modify_used   <= bank_used;
      modify_value  <= bank_store;
      modify_strobe <= bank_strobe;
      modify_value2 <= bank_operand2;
    end
  end

  assign idle   = (state == SMEM_IDLE);
  assign done   = (state == SMEM_DONE);
  assign replay = (state == SMEM_PASS) && ((pending & ~served) != '0);

endmodule
