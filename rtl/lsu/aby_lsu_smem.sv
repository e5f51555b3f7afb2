// Shared memory, stages P, B and D. P plans one pass of the shared queue's
// head: every bank serves its lowest pending lane and the other lanes on that
// word, and lanes left over replay from the head in the next cycle while
// younger instructions wait. B drives the banks from the registered plan, and
// D writes the read data of loads and atomics into the instruction's result
// entry. Byte and halfword stores and atomics write their merged word in the
// cycle after B, and P plans nothing in that cycle.
module aby_lsu_smem
  import aby_pkg::*;
  import aby_lsu_pkg::*;
#(
    localparam int unsigned BANK_W = $clog2(SMEM_BANKS),
    localparam int unsigned ROWS = SMEM_BYTES / 4 / SMEM_BANKS,
    localparam int unsigned ROW_W = $clog2(ROWS)
) (
    input logic clk,
    input logic rst_n,

    input  logic          head_valid,
    input  shared_entry_t head,
    output logic          pop,

    input  logic          result_free,
    input  result_index_t result_next,
    output logic          alloc,

    output logic          write_valid,
    output result_index_t write_index,
    output mask_t         write_mask,
    output warp_data_t    write_data,
    output logic          commit,

    output logic replay
);

  // Pending lanes of this pass
  logic replaying;
  mask_t remaining;
  result_index_t replay_index;
  logic rmw_block;
  logic launch;
  mask_t pending;
  lsu_op_e op;
  logic is_load;
  logic is_word_store;
  logic is_atomic;
  logic is_rmw;

  assign op = head.op;
  assign is_load = is_load_op(op);
  assign is_word_store = (op == LSU_SW);
  assign is_atomic = !is_load && !is_store_op(op);
  assign is_rmw = !is_load && !is_word_store;
  assign pending = replaying ? remaining : head.lanes;
  assign launch = head_valid && !rmw_block && (replaying || result_free);

  // Leaders and broadcast groups
  logic [THREADS-1:0] leader;
  logic [THREADS-1:0] served;
  logic [THREADS-1:0][BANK_W-1:0] lane_bank;
  logic [THREADS-1:0][ROW_W-1:0] lane_row;
  mask_t left;
  logic last;

  always_comb begin
    for (int i = 0; i < THREADS; i++) begin
      lane_bank[i] = head.word[i][BANK_W-1:0];
      lane_row[i]  = head.word[i][SMEM_WORD_W-1:BANK_W];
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
        leader_on_word[j] = leader[j] && (head.word[j] == head.word[i]);
      end
      served[i] = leader[i] || (!is_atomic && pending[i] && (|leader_on_word));
    end
  end

  assign left = pending & ~served;
  assign last = (left == '0);
  assign pop = launch && last;
  assign alloc = launch && !replaying;
  assign replay = launch && !last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replaying <= 1'b0;
      rmw_block <= 1'b0;
    end else begin
      if (launch) begin
        replaying <= !last;
      end
      rmw_block <= launch && is_rmw && (pending != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      remaining <= left;
    end
    if (alloc) begin
      replay_index <= result_next;
    end
  end

  // Bank rows. A bank has at most one leader, so rows are combined with OR trees.
  logic [SMEM_BANKS-1:0] bank_used;
  logic [SMEM_BANKS-1:0][ROW_W-1:0] bank_row;
  logic [SMEM_BANKS-1:0][THREADS-1:0] bank_served;

  for (genvar b = 0; b < SMEM_BANKS; b++) begin : g_bank_select
    always_comb begin
      logic [THREADS-1:0][ROW_W-1:0] term;
      logic [THREADS-1:0] bank_leader;
      for (int i = 0; i < THREADS; i++) begin
        bank_leader[i] = leader[i] && (lane_bank[i] == BANK_W'(b));
        bank_served[b][i] = served[i] && (lane_bank[i] == BANK_W'(b));
        term[i] = bank_leader[i] ? lane_row[i] : '0;
      end
      for (int span = THREADS / 2; span >= 1; span = span / 2) begin
        for (int i = 0; i < span; i++) begin
          term[i] = term[2*i] | term[2*i+1];
        end
      end
      bank_row[b]  = term[0];
      bank_used[b] = |bank_leader;
    end
  end

  // Bytes each lane writes in its word
  logic [THREADS-1:0][3:0] lane_enable;
  logic [THREADS-1:0][31:0] lane_value;

  always_comb begin
    for (int i = 0; i < THREADS; i++) begin
      unique case (op)
        LSU_SB: begin
          lane_enable[i] = 4'b0001 << head.byte_offset[i];
          lane_value[i]  = {4{head.data[i][7:0]}};
        end
        LSU_SH: begin
          lane_enable[i] = head.byte_offset[i][1] ? 4'b1100 : 4'b0011;
          lane_value[i]  = {2{head.data[i][15:0]}};
        end
        default: begin
          lane_enable[i] = 4'b1111;
          lane_value[i]  = head.data[i];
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
        term[i] = bank_served[b][i] ? head.data2[i] : '0;
      end
      for (int span = THREADS / 2; span >= 1; span = span / 2) begin
        for (int i = 0; i < span; i++) begin
          term[i] = term[2*i] | term[2*i+1];
        end
      end
      bank_operand2[b] = term[0];
    end
  end

  // B stage
  logic b_valid;
  logic modify_active;
  lsu_op_e b_op;
  logic b_word_store;
  logic b_read;
  logic b_last;
  result_index_t b_index;
  mask_t b_served;
  logic [SMEM_BANKS-1:0] b_used;
  logic [SMEM_BANKS-1:0][ROW_W-1:0] b_row;
  logic [SMEM_BANKS-1:0][31:0] b_store;
  logic [SMEM_BANKS-1:0][3:0] b_strobe;
  logic [SMEM_BANKS-1:0][31:0] b_operand2;
  logic [THREADS-1:0][BANK_W-1:0] b_lane_bank;
  lane_bytes_t b_lane_byte;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      modify_active <= 1'b0;
    end else begin
      b_valid <= launch;
      modify_active <= rmw_block;
    end
  end

  always_ff @(posedge clk) begin
    if (launch) begin
      b_op <= op;
      b_word_store <= is_word_store;
      b_read <= !is_store_op(op);
      b_last <= last;
      b_index <= replaying ? replay_index : result_next;
      b_served <= served;
      b_used <= bank_used;
      b_row <= bank_row;
      b_store <= bank_store;
      b_strobe <= bank_strobe;
      b_operand2 <= bank_operand2;
      b_lane_bank <= lane_bank;
      b_lane_byte <= head.byte_offset;
    end
  end

  // Modify step of byte, halfword and atomic passes
  logic [SMEM_BANKS-1:0][31:0] bank_rdata;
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

  // AMOCAS compares with operand2 (rd's old value) and swaps in the store value
  always_comb begin
    for (int b = 0; b < SMEM_BANKS; b++) begin
      if (b_op != LSU_SB && b_op != LSU_SH) begin
        modify_word[b] = amo(b_op, bank_rdata[b], (b_op == LSU_AMOCAS) ? b_operand2[b] : b_store[b], b_store[b]);
      end else begin
        for (int k = 0; k < 4; k++) begin
          modify_word[b][k*8+:8] = b_strobe[b][k] ? b_store[b][k*8+:8] : bank_rdata[b][k*8+:8];
        end
      end
    end
  end

  // Bank port
  logic [SMEM_BANKS-1:0] bank_en;
  logic bank_we;
  logic [SMEM_BANKS-1:0][31:0] bank_wdata;

  always_comb begin
    bank_en = '0;
    bank_we = 1'b0;
    bank_wdata = b_store;
    if (b_valid) begin
      bank_en = b_used;
      bank_we = b_word_store;
    end else if (modify_active) begin
      bank_en = b_used;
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
        .addr (b_row[b]),
        .wdata(bank_wdata[b]),
        .rdata(bank_rdata[b])
    );
  end

  // D stage
  logic d_valid;
  logic d_read;
  logic d_last;
  lsu_op_e d_op;
  result_index_t d_index;
  mask_t d_served;
  logic [THREADS-1:0][BANK_W-1:0] d_lane_bank;
  lane_bytes_t d_lane_byte;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      d_read <= b_read;
      d_last <= b_last;
      d_op <= b_op;
      d_index <= b_index;
      d_served <= b_served;
      d_lane_bank <= b_lane_bank;
      d_lane_byte <= b_lane_byte;
    end
  end

  always_comb begin
    for (int i = 0; i < THREADS; i++) begin
      write_data[i] = extract_load(d_op, bank_rdata[d_lane_bank[i]], d_lane_byte[i]);
    end
  end

  assign write_valid = d_valid && d_read;
  assign write_index = d_index;
  assign write_mask  = d_served;
  assign commit      = d_valid && d_last;

endmodule
