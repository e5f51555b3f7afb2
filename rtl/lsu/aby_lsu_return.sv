// Return path of global loads, atomics and fences. Each such instruction
// holds a tag that counts its lines in flight. Returned lines, and the shared
// threads of a mixed instruction handed over at the end, pass one at a time
// through a response stage that writes their beats to the MRF write queue.
// When the last line of a tag is in, its completion goes to a small queue
// that write-back drains.
module aby_lsu_return
  import aby_pkg::*;
  import aby_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                         alloc_valid,
    input  done_t                        alloc_done,
    input  lsu_op_e                      alloc_op,
    input  logic    [  THREADS-1:0][1:0] alloc_byte,
    output logic                         free_found,
    output logic    [LSU_TAG_W-1:0]      free_tag,
    input  warp_t                        query_warp,
    output logic                         warp_busy,

    input logic line_sent,
    input logic lines_done,

    input  logic       handoff_valid,
    input  mask_t      handoff_mask,
    input  warp_data_t handoff_data,
    output logic       handoff_taken,

    input  logic                       resp_valid,
    output logic                       resp_ready,
    input  logic       [LSU_TAG_W-1:0] resp_tag,
    input  mask_t                      resp_mask,
    input  warp_data_t                 resp_data,
    input  logic                       resp_err,
    input  logic                       miss_valid,
    input  logic       [LSU_TAG_W-1:0] miss_tag,

    input logic [WARPS-1:0] warp_killed,
    aby_mrfwr_if.src mrfwr,

    output logic  mark_valid,
    output warp_t mark_warp,
    output reg_t  mark_rd,

    output logic  done_valid,
    output done_t done_head,
    input  logic  done_ready,

    output logic         bus_error,
    output warp_t        bus_error_warp,
    output logic  [31:0] bus_error_pc
);

  localparam int unsigned COUNT_W = 6;
  localparam int unsigned DONE_DEPTH = 4;
  localparam int unsigned DONE_PTR_W = $clog2(DONE_DEPTH);

  // Tag table
  logic [LSU_TAGS-1:0] tag_valid;
  logic [LSU_TAGS-1:0][COUNT_W-1:0] tag_count;
  logic [LSU_TAGS-1:0] tag_sent;
  done_t [LSU_TAGS-1:0] tag_done;
  lsu_op_e [LSU_TAGS-1:0] tag_op;
  logic [LSU_TAGS-1:0][THREADS-1:0][1:0] tag_byte;
  logic [LSU_TAG_W-1:0] cur_tag;

  // Lowest free tag and the tags of the queried warp
  logic [LSU_TAGS-1:0] tag_free_below;
  logic [LSU_TAGS-1:0] tag_free_first;
  logic [LSU_TAGS-1:0] tag_of_warp;

  always_comb begin
    tag_free_below = ~tag_valid << 1;
    for (int span = 1; span < LSU_TAGS; span = span * 2) begin
      tag_free_below = tag_free_below | (tag_free_below << span);
    end
    tag_free_first = ~tag_valid & ~tag_free_below;
    for (int b = 0; b < LSU_TAG_W; b++) begin
      logic [LSU_TAGS-1:0] select;
      for (int t = 0; t < LSU_TAGS; t++) begin
        select[t] = tag_free_first[t] && (((t >> b) & 1) != 0);
      end
      free_tag[b] = |select;
    end
    for (int t = 0; t < LSU_TAGS; t++) begin
      tag_of_warp[t] = tag_valid[t] && (tag_done[t].warp == query_warp);
    end
  end
  assign free_found = !(&tag_valid);
  assign warp_busy  = |tag_of_warp;

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      cur_tag <= free_tag;
    end
  end

  // Response stage
  logic resp_busy;
  logic [LSU_TAG_W-1:0] stage_tag;
  mask_t stage_mask;
  warp_data_t stage_data;
  logic stage_err;
  beat_t stage_beat;
  logic beat_has_lanes;
  logic last_beat;
  logic stage_killed;
  logic count_done;
  logic finish;
  logic done_full;

  assign handoff_taken = handoff_valid && !resp_busy;
  assign resp_ready = !resp_busy && !handoff_valid && rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_busy <= 1'b0;
    end else if (handoff_taken || (resp_valid && resp_ready)) begin
      resp_busy <= 1'b1;
    end else if (finish) begin
      resp_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff_taken) begin
      stage_tag  <= cur_tag;
      stage_mask <= handoff_mask;
      stage_data <= handoff_data;
      stage_err  <= 1'b0;
      stage_beat <= '0;
    end else if (resp_valid && resp_ready) begin
      stage_tag  <= resp_tag;
      stage_mask <= resp_mask;
      stage_data <= resp_data;
      stage_err  <= resp_err;
      stage_beat <= '0;
    end else if (resp_busy && (!beat_has_lanes || mrfwr.ready || stage_killed) && !last_beat) begin
      stage_beat <= stage_beat + 1'b1;
    end
  end

  // A destination of x0 writes nothing, since warp register 0 holds the thread index
  assign beat_has_lanes = tag_done[stage_tag].rd_en && (|stage_mask[int'(stage_beat)*LANES+:LANES]);
  assign last_beat = (stage_beat == beat_t'(BEATS - 1));
  assign stage_killed = warp_killed[tag_done[stage_tag].warp];
  assign count_done = (tag_count[stage_tag] == COUNT_W'(1)) && tag_sent[stage_tag];
  assign finish = resp_busy && last_beat && (!beat_has_lanes || mrfwr.ready || stage_killed)
      && !(count_done && done_full);

  // MRF write queue. Threads of a killed warp are dropped here.
  always_comb begin
    mrfwr.valid = resp_busy && beat_has_lanes && !stage_killed && !(last_beat && count_done && done_full);
    mrfwr.warp = tag_done[stage_tag].warp;
    mrfwr.rd = tag_done[stage_tag].rd;
    mrfwr.seq = tag_done[stage_tag].seq;
    mrfwr.cause = MRFWR_LOAD;
    mrfwr.beat = stage_beat;
    mrfwr.mask = stage_mask[int'(stage_beat)*LANES+:LANES];
    for (int l = 0; l < LANES; l++) begin
      mrfwr.data[l] = extract_load(
        tag_op[stage_tag],
        stage_data[int'(stage_beat)*LANES+l],
        tag_byte[stage_tag][int'(stage_beat)*LANES+l]
      );
    end
  end

  // Tag table updates
  logic count_up;
  logic mark_sent;

  assign count_up  = line_sent || handoff_taken;
  assign mark_sent = lines_done || handoff_taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
      tag_count <= '0;
      tag_sent  <= '0;
    end else begin
      if (alloc_valid) begin
        tag_valid[free_tag] <= 1'b1;
        tag_count[free_tag] <= '0;
        tag_sent[free_tag]  <= 1'b0;
      end
      if (!(count_up && finish && cur_tag == stage_tag)) begin
        if (count_up) begin
          tag_count[cur_tag] <= tag_count[cur_tag] + 1'b1;
        end
        if (finish) begin
          tag_count[stage_tag] <= tag_count[stage_tag] - 1'b1;
        end
      end
      if (mark_sent) begin
        tag_sent[cur_tag] <= 1'b1;
      end
      if (finish && count_done) begin
        tag_valid[stage_tag] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      tag_done[free_tag] <= alloc_done;
      tag_op[free_tag]   <= alloc_op;
      tag_byte[free_tag] <= alloc_byte;
    end
  end

  // Long-latency marks from L1 misses
  assign mark_valid = miss_valid && tag_valid[miss_tag] && tag_done[miss_tag].rd_en;
  assign mark_warp = tag_done[miss_tag].warp;
  assign mark_rd = tag_done[miss_tag].rd;

  // Completion queue
  done_t [DONE_DEPTH-1:0] done_entry;
  logic [DONE_DEPTH-1:0] done_held;
  logic [DONE_PTR_W-1:0] done_rd;
  logic [DONE_PTR_W-1:0] done_wr;
  logic done_push;
  logic done_pop;

  assign done_full  = done_held[done_wr];
  assign done_push  = finish && count_done;
  assign done_pop   = done_valid && done_ready;
  assign done_valid = done_held[done_rd];
  assign done_head  = done_entry[done_rd];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_held <= '0;
      done_rd   <= '0;
      done_wr   <= '0;
    end else begin
      if (done_push) begin
        done_held[done_wr] <= 1'b1;
        done_wr <= done_wr + 1'b1;
      end
      if (done_pop) begin
        done_held[done_rd] <= 1'b0;
        done_rd <= done_rd + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (done_push) begin
      done_entry[done_wr] <= tag_done[stage_tag];
    end
  end

  // Bus errors, reported once the response has passed the stage
  assign bus_error = finish && stage_err;
  assign bus_error_warp = tag_done[stage_tag].warp;
  assign bus_error_pc = tag_done[stage_tag].pc;

endmodule
