// Global atomics in the L1: one exclusive read, lane-order update, exclusive write.
// The unit owns a line buffer, so the R beats of its read always have a place
// to go. Lanes are applied one per cycle in lane order, each lane receiving the
// word as it was before its own update. An OKAY answer to the exclusive write
// restarts the sequence with a new exclusive read.
module aby_l1d_atomic
  import aby_pkg::*;
#(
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
    output logic                                     idle,
    output logic                                     busy,
    output logic       [LINE_ADDR_W-1:0]             line,
    output logic       [     MSHR_W-1:0]             mshr,

    // R beats of the exclusive read
    input  logic                  beat_valid,
    input  logic [           1:0] beat_index,
    input  logic [AXI_DATA_W-1:0] beat_data,
    input  logic [           1:0] beat_resp,
    output logic                  read_again,

    // Older reads of the line still in flight
    input logic line_read_busy,

    // Exclusive write
    output logic                        write_valid,
    output logic [LINE_WORDS-1:0][31:0] write_data,
    output logic [LINE_BYTES-1:0]       write_strobe,
    input  logic                        write_sent,
    output logic                        write_pending,
    input  logic                        b_valid,
    input  logic [           1:0]       b_resp,

    // Old values per lane
    output logic                        resp_valid,
    output logic       [DMEM_TAG_W-1:0] resp_tag,
    output mask_t                       resp_mask,
    output warp_data_t                  resp_data,
    output logic                        resp_err,
    input  logic                        resp_taken,
    output logic                        done
);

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

  atom_e state;
  lsu_op_e op;
  mask_t lane_mask;
  mask_t remaining;
  logic [THREADS-1:0][WORD_W-1:0] lane_word;
  warp_data_t operand;
  warp_data_t operand2;
  logic [LINE_WORDS-1:0][31:0] line_data;
  logic [LINE_WORDS-1:0] touched;
  logic [1:0] beats_seen;
  logic read_failed;

  // Next lane and its update
  logic [4:0] lane;
  logic lane_found;
  word_t old_word;
  word_t new_word;

  always_comb begin
    lane = '0;
    lane_found = 1'b0;
    for (int i = THREADS - 1; i >= 0; i--) begin
      if (remaining[i]) begin
        lane = 5'(i);
        lane_found = 1'b1;
      end
    end
  end

  assign old_word = line_data[lane_word[lane]];

  always_comb begin
    unique case (op)
      LSU_AMOSWAP: new_word = operand[lane];
      LSU_AMOADD: new_word = old_word + operand[lane];
      LSU_AMOXOR: new_word = old_word ^ operand[lane];
      LSU_AMOAND: new_word = old_word & operand[lane];
      LSU_AMOOR: new_word = old_word | operand[lane];
      LSU_AMOMIN:
      new_word = ($signed(old_word) < $signed(operand[lane])) ? old_word : operand[lane];
      LSU_AMOMAX:
      new_word = ($signed(old_word) > $signed(operand[lane])) ? old_word : operand[lane];
      LSU_AMOMINU: new_word = (old_word < operand[lane]) ? old_word : operand[lane];
      LSU_AMOMAXU: new_word = (old_word > operand[lane]) ? old_word : operand[lane];
      LSU_AMOCAS: new_word = (old_word == operand[lane]) ? operand2[lane] : old_word;
      default: new_word = old_word;
    endcase
  end

  // Sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ATOM_IDLE;
      beats_seen <= '0;
      read_failed <= 1'b0;
      resp_err <= 1'b0;
    end else begin
      unique case (state)
        ATOM_IDLE: begin
          if (start_valid) begin
            state <= ATOM_READ;
            beats_seen <= '0;
            read_failed <= 1'b0;
            resp_err <= 1'b0;
          end
        end
        ATOM_READ: begin
          if (beat_valid) begin
            beats_seen <= beats_seen + 1'b1;
            // OKAY to an exclusive read means the slave has no monitor
            if (beat_resp != RESP_EXOKAY) begin
              read_failed <= 1'b1;
            end
            if (beats_seen == 2'(AXI_BEATS_PER_LINE - 1)) begin
              if (read_failed || beat_resp != RESP_EXOKAY) begin
                state <= ATOM_RESPOND;
                resp_err <= 1'b1;
              end else begin
                state <= ATOM_APPLY;
              end
            end
          end
        end
        ATOM_APPLY: begin
          if (!lane_found || remaining == (mask_t'(1) << lane)) begin
            state <= ATOM_ORDER;
          end
        end
        ATOM_ORDER: begin
          if (!line_read_busy) begin
            state <= ATOM_WRITE;
          end
        end
        ATOM_WRITE: begin
          if (write_sent) begin
            state <= ATOM_WAIT_B;
          end
        end
        ATOM_WAIT_B: begin
          if (b_valid) begin
            if (b_resp == RESP_EXOKAY) begin
              state <= ATOM_RESPOND;
            end else if (b_resp == RESP_OKAY) begin
              state <= ATOM_READ;
              beats_seen <= '0;
              read_failed <= 1'b0;
            end else begin
              state <= ATOM_RESPOND;
              resp_err <= 1'b1;
            end
          end
        end
        ATOM_RESPOND: begin
          if (resp_taken) begin
            state <= ATOM_IDLE;
          end
        end
        default: state <= ATOM_IDLE;
      endcase
    end
  end

  // Request and lane state
  always_ff @(posedge clk) begin
    if (state == ATOM_IDLE && start_valid) begin
      op <= start_op;
      resp_tag <= start_tag;
      line <= start_line;
      lane_mask <= start_mask;
      lane_word <= start_word;
      operand <= start_data;
      operand2 <= start_data2;
      mshr <= start_mshr;
    end
    if (state == ATOM_READ && beat_valid) begin
      line_data[beat_index*BEAT_WORDS+:BEAT_WORDS] <= beat_data;
      if (beats_seen == 2'(AXI_BEATS_PER_LINE - 1)) begin
        remaining <= lane_mask;
        touched   <= '0;
      end
    end
    if (state == ATOM_APPLY && lane_found) begin
      line_data[lane_word[lane]] <= new_word;
      resp_data[lane] <= old_word;
      touched[lane_word[lane]] <= 1'b1;
      remaining[lane] <= 1'b0;
    end
  end

  // Strobes on the words the lanes touched
  always_comb begin
    for (int w = 0; w < LINE_WORDS; w++) begin
      write_strobe[w*4+:4] = {4{touched[w]}};
    end
  end

  assign write_data = line_data;
  assign write_valid = (state == ATOM_WRITE);
  assign write_pending = (state == ATOM_WRITE) || (state == ATOM_WAIT_B);
  assign read_again = (state == ATOM_WAIT_B) && b_valid && (b_resp == RESP_OKAY);
  assign resp_valid = (state == ATOM_RESPOND);
  assign resp_mask = lane_mask;
  assign done = (state == ATOM_RESPOND) && resp_taken;
  assign idle = (state == ATOM_IDLE);
  assign busy = (state != ATOM_IDLE);

endmodule
