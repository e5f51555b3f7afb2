// Global atomics in the L1: exclusive read, one apply pass over the line, exclusive write.
// Each of SLOTS sequences owns an MSHR, whose number is the ID of both halves
// of its exclusive pair, and a line buffer for its R beats. Slots take
// different lines, so several warps' atomics overlap their round trips. One
// shared engine applies a slot's lanes, every word in parallel and lanes of
// one word one a cycle in lane order, and an OKAY to the exclusive write sends
// the slot back to read the line again.
module aby_l1d_atomic
  import aby_pkg::*;
#(
    parameter  int unsigned SLOTS  = 4,
    localparam int unsigned MSHR_W = $clog2(L1_MSHRS),
    localparam int unsigned WORD_W = $clog2(LINE_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Start from the request stage
    input  logic                                     start_valid,
    input  lsu_op_e                                  start_op,
    input  logic       [ DMEM_TAG_W-1:0]             start_tag,
    input  logic       [LINE_ADDR_W-1:0]             start_line,
    input  mask_t                                    start_mask,
    input  logic       [    THREADS-1:0][WORD_W-1:0] start_word,
    input  warp_data_t                               start_data,
    input  warp_data_t                               start_data2,
    input  logic       [     MSHR_W-1:0]             start_mshr,
    output logic                                     slot_free,
    output logic                                     busy,

    // Lines in flight, and whether older reads of each are still out
    output logic [SLOTS-1:0][LINE_ADDR_W-1:0] slot_line,
    input  logic [SLOTS-1:0]                  slot_line_read_busy,

    // R beats of the exclusive reads
    input  logic                  beat_valid,
    input  logic [    MSHR_W-1:0] beat_mshr,
    input  logic [           1:0] beat_index,
    input  logic [AXI_DATA_W-1:0] beat_data,
    input  logic [           1:0] beat_resp,
    output logic                  read_again,
    output logic [    MSHR_W-1:0] again_mshr,

    // Exclusive write
    output logic                         write_valid,
    output logic [   AXI_ID_W-1:0]       write_id,
    output logic [LINE_ADDR_W-1:0]       write_line,
    output logic [ LINE_WORDS-1:0][31:0] write_data,
    output logic [ LINE_BYTES-1:0]       write_strobe,
    input  logic                         write_sent,
    input  logic                         b_valid,
    input  logic [   AXI_ID_W-1:0]       b_id,
    input  logic [            1:0]       b_resp,

    // Old values per lane
    output logic                        resp_valid,
    output logic       [DMEM_TAG_W-1:0] resp_tag,
    output mask_t                       resp_mask,
    output warp_data_t                  resp_data,
    output logic                        resp_err,
    input  logic                        resp_taken,
    output logic                        done,
    output logic       [    MSHR_W-1:0] done_mshr
);

  localparam int unsigned SLOT_W = (SLOTS > 1) ? $clog2(SLOTS) : 1;
  localparam int unsigned BEAT_WORDS = AXI_DATA_W / 32;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  typedef enum logic [2:0] {
    ATOM_IDLE,
    ATOM_READ,
    ATOM_APPLY,
    ATOM_ORDER,
    ATOM_WRITE,
    ATOM_WAIT_B,
    ATOM_RESPOND
  } atom_e;

  // Slot state
  atom_e [SLOTS-1:0] state;
  lsu_op_e [SLOTS-1:0] op;
  logic [SLOTS-1:0][DMEM_TAG_W-1:0] tag;
  logic [SLOTS-1:0][MSHR_W-1:0] mshr;
  mask_t [SLOTS-1:0] lane_mask;
  mask_t [SLOTS-1:0] remaining;
  logic [SLOTS-1:0][THREADS-1:0][WORD_W-1:0] lane_word;
  warp_data_t [SLOTS-1:0] operand;
  warp_data_t [SLOTS-1:0] operand2;
  warp_data_t [SLOTS-1:0] old_data;
  logic [SLOTS-1:0][LINE_WORDS-1:0][31:0] line_data;
  logic [SLOTS-1:0][LINE_WORDS-1:0] touched;
  logic [SLOTS-1:0][1:0] beats_seen;
  logic [SLOTS-1:0] read_failed;
  logic [SLOTS-1:0] failed;

  // Slot picks: a free slot to start, the slot a beat or B belongs to, and
  // the lowest slot waiting for the engine, the write port or the response
  logic [SLOT_W-1:0] start_slot;
  logic [SLOTS-1:0] beat_hit;
  logic [SLOTS-1:0] b_hit;
  logic apply_found;
  logic [SLOT_W-1:0] apply_slot;
  logic write_found;
  logic [SLOT_W-1:0] write_first;
  logic respond_found;
  logic [SLOT_W-1:0] respond_slot;

  always_comb begin
    slot_free = 1'b0;
    start_slot = '0;
    apply_found = 1'b0;
    apply_slot = '0;
    write_found = 1'b0;
    write_first = '0;
    respond_found = 1'b0;
    respond_slot = '0;
    for (int s = SLOTS - 1; s >= 0; s--) begin
      if (state[s] == ATOM_IDLE) begin
        slot_free  = 1'b1;
        start_slot = SLOT_W'(s);
      end
      if (state[s] == ATOM_APPLY) begin
        apply_found = 1'b1;
        apply_slot  = SLOT_W'(s);
      end
      if (state[s] == ATOM_WRITE) begin
        write_found = 1'b1;
        write_first = SLOT_W'(s);
      end
      if (state[s] == ATOM_RESPOND) begin
        respond_found = 1'b1;
        respond_slot  = SLOT_W'(s);
      end
    end
    for (int s = 0; s < SLOTS; s++) begin
      beat_hit[s] = beat_valid && (state[s] == ATOM_READ) && (mshr[s] == beat_mshr);
      b_hit[s] = b_valid && (state[s] == ATOM_WAIT_B) && (AXI_ID_W'(mshr[s]) == b_id);
    end
  end

  // Apply engine: a lane goes when no lower remaining lane has its word
  mask_t apply_ready;
  warp_data_t apply_old;
  warp_data_t apply_new;
  logic apply_last;

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      logic [THREADS-1:0] lower_on_word;
      for (int k = 0; k < THREADS; k++) begin
        lower_on_word[k] = (k < l) && remaining[apply_slot][k]
            && (lane_word[apply_slot][k] == lane_word[apply_slot][l]);
      end
      apply_ready[l] = remaining[apply_slot][l] && !(|lower_on_word);
      apply_old[l] = line_data[apply_slot][lane_word[apply_slot][l]];
    end
  end

  for (genvar l = 0; l < THREADS; l++) begin : g_lane
    word_t a;
    word_t b;
    word_t old_word;
    assign a = operand[apply_slot][l];
    assign b = operand2[apply_slot][l];
    assign old_word = apply_old[l];

    always_comb begin
      unique case (op[apply_slot])
        LSU_AMOSWAP: apply_new[l] = a;
        LSU_AMOADD: apply_new[l] = old_word + a;
        LSU_AMOXOR: apply_new[l] = old_word ^ a;
        LSU_AMOAND: apply_new[l] = old_word & a;
        LSU_AMOOR: apply_new[l] = old_word | a;
        LSU_AMOMIN: apply_new[l] = ($signed(old_word) < $signed(a)) ? old_word : a;
        LSU_AMOMAX: apply_new[l] = ($signed(old_word) > $signed(a)) ? old_word : a;
        LSU_AMOMINU: apply_new[l] = (old_word < a) ? old_word : a;
        LSU_AMOMAXU: apply_new[l] = (old_word > a) ? old_word : a;
        LSU_AMOCAS: apply_new[l] = (old_word == a) ? b : old_word;
        default: apply_new[l] = old_word;
      endcase
    end
  end

  assign apply_last = (remaining[apply_slot] & ~apply_ready) == '0;

  // New value of each word. A pass writes a word from at most one lane, so the
  // lanes are combined with OR trees rather than a chain of selects in lane order.
  logic [LINE_WORDS-1:0] apply_word_hit;
  logic [LINE_WORDS-1:0][31:0] apply_word_new;

  for (genvar w = 0; w < LINE_WORDS; w++) begin : g_apply_word
    logic [THREADS-1:0] select;

    always_comb begin
      logic [THREADS-1:0][31:0] term;
      for (int l = 0; l < THREADS; l++) begin
        select[l] = apply_ready[l] && (lane_word[apply_slot][l] == WORD_W'(w));
        term[l]   = select[l] ? apply_new[l] : '0;
      end
      for (int span = THREADS / 2; span >= 1; span = span / 2) begin
        for (int i = 0; i < span; i++) begin
          term[i] = term[2*i] | term[2*i+1];
        end
      end
      apply_word_new[w] = term[0];
    end

    assign apply_word_hit[w] = |select;
  end

  // Write port: the first slot presented keeps it until its burst is sent
  logic write_hold;
  logic [SLOT_W-1:0] write_held;
  logic [SLOT_W-1:0] write_slot;

  assign write_slot = write_hold ? write_held : write_first;
  assign write_valid = write_hold || write_found;
  assign write_id = AXI_ID_W'(mshr[write_slot]);
  assign write_line = slot_line[write_slot];
  assign write_data = line_data[write_slot];

  always_comb begin
    for (int w = 0; w < LINE_WORDS; w++) begin
      write_strobe[w*4+:4] = {4{touched[write_slot][w]}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_hold <= 1'b0;
    end else if (write_sent) begin
      write_hold <= 1'b0;
    end else if (write_valid) begin
      write_hold <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (write_valid && !write_hold) begin
      write_held <= write_first;
    end
  end

  // Sequences
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        state[s] <= ATOM_IDLE;
        beats_seen[s] <= '0;
        read_failed[s] <= 1'b0;
        failed[s] <= 1'b0;
      end
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        unique case (state[s])
          ATOM_IDLE: begin
            if (start_valid && start_slot == SLOT_W'(s)) begin
              state[s] <= ATOM_READ;
              beats_seen[s] <= '0;
              read_failed[s] <= 1'b0;
              failed[s] <= 1'b0;
            end
          end
          ATOM_READ: begin
            if (beat_hit[s]) begin
              beats_seen[s] <= beats_seen[s] + 1'b1;
              // OKAY to an exclusive read means the slave has no monitor
              if (beat_resp != RESP_EXOKAY) begin
                read_failed[s] <= 1'b1;
              end
              if (beats_seen[s] == 2'(AXI_BEATS_PER_LINE - 1)) begin
                if (read_failed[s] || beat_resp != RESP_EXOKAY) begin
                  state[s]  <= ATOM_RESPOND;
                  failed[s] <= 1'b1;
                end else begin
                  state[s] <= ATOM_APPLY;
                end
              end
            end
          end
          ATOM_APPLY: begin
            if (apply_slot == SLOT_W'(s) && apply_last) begin
              state[s] <= ATOM_ORDER;
            end
          end
          ATOM_ORDER: begin
            if (!slot_line_read_busy[s]) begin
              state[s] <= ATOM_WRITE;
            end
          end
          ATOM_WRITE: begin
            if (write_sent && write_slot == SLOT_W'(s)) begin
              state[s] <= ATOM_WAIT_B;
            end
          end
          ATOM_WAIT_B: begin
            if (b_hit[s]) begin
              if (b_resp == RESP_EXOKAY) begin
                state[s] <= ATOM_RESPOND;
              end else if (b_resp == RESP_OKAY) begin
                state[s] <= ATOM_READ;
                beats_seen[s] <= '0;
                read_failed[s] <= 1'b0;
              end else begin
                state[s]  <= ATOM_RESPOND;
                failed[s] <= 1'b1;
              end
            end
          end
          ATOM_RESPOND: begin
            if (resp_taken && respond_slot == SLOT_W'(s)) begin
              state[s] <= ATOM_IDLE;
            end
          end
          default: state[s] <= ATOM_IDLE;
        endcase
      end
    end
  end

  // Request, line and lane data
  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (state[s] == ATOM_IDLE && start_valid && start_slot == SLOT_W'(s)) begin
        op[s] <= start_op;
        tag[s] <= start_tag;
        slot_line[s] <= start_line;
        lane_mask[s] <= start_mask;
        lane_word[s] <= start_word;
        operand[s] <= start_data;
        operand2[s] <= start_data2;
        mshr[s] <= start_mshr;
      end
      if (beat_hit[s]) begin
        line_data[s][beat_index*BEAT_WORDS+:BEAT_WORDS] <= beat_data;
        if (beats_seen[s] == 2'(AXI_BEATS_PER_LINE - 1)) begin
          remaining[s] <= lane_mask[s];
          touched[s]   <= '0;
        end
      end
      if (state[s] == ATOM_APPLY && apply_slot == SLOT_W'(s)) begin
        remaining[s] <= remaining[s] & ~apply_ready;
        for (int l = 0; l < THREADS; l++) begin
          if (apply_ready[l]) begin
            old_data[s][l] <= apply_old[l];
          end
        end
        for (int w = 0; w < LINE_WORDS; w++) begin
          if (apply_word_hit[w]) begin
            line_data[s][w] <= apply_word_new[w];
            touched[s][w] <= 1'b1;
          end
        end
      end
    end
  end

  // Response and release
  assign resp_valid = respond_found;
  assign resp_tag = tag[respond_slot];
  assign resp_mask = lane_mask[respond_slot];
  assign resp_data = old_data[respond_slot];
  assign resp_err = failed[respond_slot];
  assign done = respond_found && resp_taken;
  assign done_mshr = mshr[respond_slot];

  always_comb begin
    read_again = 1'b0;
    again_mshr = '0;
    busy = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      if (b_hit[s] && b_resp == RESP_OKAY) begin
        read_again = 1'b1;
        again_mshr = mshr[s];
      end
      if (state[s] != ATOM_IDLE) begin
        busy = 1'b1;
      end
    end
  end

endmodule
