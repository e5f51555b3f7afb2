// Line image and byte strobes of one store request.
// Every byte of the line takes the highest active lane that writes it. We pick
// that lane with a tree of two-way selects over the lanes, upper half first, so
// the depth grows with the log of the lane count and not with the lane count.
module aby_l1d_store_line
  import aby_pkg::*;
#(
    localparam int unsigned WORD_W = $clog2(LINE_WORDS)
) (
    input  lsu_op_e                                  op,
    input  mask_t                                    mask,
    input  logic    [   THREADS-1:0][LINE_OFF_W-1:0] offset,
    input  warp_data_t                               data,
    output logic    [LINE_WORDS-1:0][          31:0] line_data,
    output logic    [LINE_BYTES-1:0]                 line_strobe,
    output logic    [LINE_WORDS-1:0]                 line_words
);

  // Lane bytes placed in their word
  logic [THREADS-1:0][3:0] lane_enable;
  logic [THREADS-1:0][31:0] lane_bytes;

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      unique case (op)
        LSU_SB: begin
          lane_enable[l] = 4'b0001 << offset[l][1:0];
          lane_bytes[l]  = {4{data[l][7:0]}};
        end
        LSU_SH: begin
          lane_enable[l] = offset[l][1] ? 4'b1100 : 4'b0011;
          lane_bytes[l]  = {2{data[l][15:0]}};
        end
        default: begin
          lane_enable[l] = 4'b1111;
          lane_bytes[l]  = data[l];
        end
      endcase
    end
  end

  // Highest writing lane of each byte
  for (genvar w = 0; w < LINE_WORDS; w++) begin : g_word
    logic [THREADS-1:0] on_word;

    always_comb begin
      for (int l = 0; l < THREADS; l++) begin
        on_word[l] = mask[l] && (offset[l][LINE_OFF_W-1:2] == WORD_W'(w));
      end
    end

    for (genvar b = 0; b < 4; b++) begin : g_byte
      always_comb begin
        logic [THREADS-1:0] write;
        logic [THREADS-1:0][7:0] value;
        for (int l = 0; l < THREADS; l++) begin
          write[l] = on_word[l] && lane_enable[l][b];
          value[l] = lane_bytes[l][b*8+:8];
        end
        for (int span = THREADS / 2; span >= 1; span = span / 2) begin
          for (int i = 0; i < span; i++) begin
            value[i] = write[2*i+1] ? value[2*i+1] : value[2*i];
            write[i] = write[2*i+1] || write[2*i];
          end
        end
        line_strobe[w*4+b] = write[0];
        line_data[w][b*8+:8] = write[0] ? value[0] : 8'h00;
      end
    end

    assign line_words[w] = |line_strobe[w*4+:4];
  end

endmodule
