// Return path, stage R. Every instruction of the global queue holds a tag
// that counts its lines still owing a response and knows whether all of its
// lines are sent and whether its shared part is still open. Returned lines
// and the shared part of mixed loads pass one at a time through a response
// stage that writes their beats to the MRF write queue. A global load served
// whole by one line is captured instead in the held result register, whose
// data leaves with the completion through write-back. A tag that owes nothing
// completes, lowest first, through a completion register.
module aby_lsu_return
  import aby_pkg::*;
  import aby_lsu_pkg::*;
#(
    localparam int unsigned TAG_COUNT_W = $clog2(LSU_TAGS + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic                         alloc_valid,
    input  done_t                        alloc_done,
    input  lsu_op_e                      alloc_op,
    input  lane_bytes_t                  alloc_byte,
    input  logic                         alloc_shared,
    input  logic                         alloc_single,
    output lsu_tag_t                     free_tag,
    output logic        [TAG_COUNT_W-1:0] tags_used,

    input logic     line_sent,
    input lsu_tag_t sent_tag,
    input logic     sent_counts,
    input logic     sent_last,

    input  logic       handoff_valid,
    input  lsu_tag_t   handoff_tag,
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

    output logic       done_valid,
    output done_t      done_head,
    output logic       done_held,
    output warp_data_t held_data,
    input  logic       done_ready,

    input  logic                 fault_pending,
    output logic                 bus_error,
    output warp_t                bus_error_warp,
    output logic  [        31:0] bus_error_pc,
    output logic  [THREAD_W-1:0] bus_error_lane
);

  localparam int unsigned COUNT_W = 6;

  // Tag table
  logic [LSU_TAGS-1:0] tag_valid;
  logic [LSU_TAGS-1:0][COUNT_W-1:0] tag_count;
  logic [LSU_TAGS-1:0] tag_sent;
  logic [LSU_TAGS-1:0] tag_shared;
  logic [LSU_TAGS-1:0] tag_single;
  done_t [LSU_TAGS-1:0] tag_done;
  lsu_op_e [LSU_TAGS-1:0] tag_op;
  lane_bytes_t [LSU_TAGS-1:0] tag_byte;

  // Lowest set tag, a log-depth prefix OR and an OR tree per index bit
  function automatic lsu_tag_t lowest_tag(logic [LSU_TAGS-1:0] bits);
    logic [LSU_TAGS-1:0] below;
    logic [LSU_TAGS-1:0] first;
    lsu_tag_t number;
    below = bits << 1;
    for (int span = 1; span < LSU_TAGS; span = span * 2) begin
      below = below | (below << span);
    end
    first = bits & ~below;
    for (int b = 0; b < LSU_TAG_W; b++) begin
      logic [LSU_TAGS-1:0] select;
      for (int t = 0; t < LSU_TAGS; t++) begin
        select[t] = first[t] && (((t >> b) & 1) != 0);
      end
      number[b] = |select;
    end
    return number;
  endfunction

  assign free_tag = lowest_tag(~tag_valid);

  // Response stage
  logic resp_busy;
  logic stage_shared;
  lsu_tag_t stage_tag;
  mask_t stage_mask;
  warp_data_t stage_data;
  logic stage_err;
  beat_t stage_beat;
  logic stage_writes;
  logic last_beat;
  logic stage_killed;
  logic finish;

  logic resp_take;
  logic hold_take;
  logic held_busy;
  logic held_waiting;
  lsu_tag_t held_tag;
  logic held_release;

  assign handoff_taken = handoff_valid && !resp_busy && rst_n;
  // No response enters the stage while the unit holds an unreported bus error.
  // Address-check faults can keep that error off the fault port for many
  // cycles, and a second error finishing meanwhile would overwrite it.
  assign resp_ready = !resp_busy && !handoff_valid && !fault_pending && rst_n;
  assign resp_take = resp_valid && resp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_busy <= 1'b0;
    end else if (handoff_taken || (resp_take && !hold_take)) begin
      resp_busy <= 1'b1;
    end else if (finish) begin
      resp_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (handoff_taken) begin
      stage_shared <= 1'b1;
      stage_tag <= handoff_tag;
      stage_mask <= handoff_mask;
      stage_data <= handoff_data;
      stage_err <= 1'b0;
      stage_beat <= '0;
    end else if (resp_valid && resp_ready) begin
      stage_shared <= 1'b0;
      stage_tag <= resp_tag;
      stage_mask <= resp_mask;
      stage_data <= resp_data;
      stage_err <= resp_err;
      stage_beat <= '0;
    end else if (resp_busy && (!stage_writes || mrfwr.ready || stage_killed) && !last_beat) begin
      stage_beat <= stage_beat + 1'b1;
    end
  end

  // A beat without lanes is still written, because the MRF counts a register
  // write at its beat-0 row. A destination of x0 writes nothing, since warp
  // register 0 holds the thread index.
  assign stage_writes = tag_done[stage_tag].rd_en && (|stage_mask);
  assign last_beat = (stage_beat == beat_t'(BEATS - 1));
  assign stage_killed = warp_killed[tag_done[stage_tag].warp];
  assign finish = resp_busy && last_beat && (!stage_writes || mrfwr.ready || stage_killed);

  // MRF write queue. Threads of a killed warp are dropped here.
  always_comb begin
    mrfwr.valid = resp_busy && stage_writes && !stage_killed;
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

  // Completion pick, lowest tag that owes nothing
  logic [LSU_TAGS-1:0] complete;
  lsu_tag_t complete_tag;
  logic done_load;
  logic done_pop;

  always_comb begin
    for (int t = 0; t < LSU_TAGS; t++) begin
      complete[t] = tag_valid[t] && tag_sent[t] && !tag_shared[t] && (tag_count[t] == '0);
    end
  end

  assign complete_tag = lowest_tag(complete);

  assign done_pop  = done_valid && done_ready;
  assign done_load = (|complete) && (!done_valid || done_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_valid <= 1'b0;
    end else if (!done_valid || done_pop) begin
      done_valid <= |complete;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_held <= 1'b0;
    end else if (done_load) begin
      done_held <= held_waiting && complete_tag == held_tag;
    end else if (done_pop) begin
      done_held <= 1'b0;
    end
  end

  assign held_release = done_pop && done_held;

  always_ff @(posedge clk) begin
    if (done_load) begin
      done_head <= tag_done[complete_tag];
    end
  end

  // Held result. Whether a load qualifies is settled at Q and kept in its tag,
  // so the response path reads one flop. A response is taken only into a
  // register that is free at the start of the cycle and never waits for it,
  // so a load that finds the register busy or draining takes the stage.
  assign hold_take = resp_take && !held_busy && tag_single[resp_tag] && !resp_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_busy <= 1'b0;
      held_waiting <= 1'b0;
    end else begin
      if (hold_take) begin
        held_busy <= 1'b1;
        held_waiting <= 1'b1;
      end else if (held_release) begin
        held_busy <= 1'b0;
      end
      if (done_load && held_waiting && complete_tag == held_tag) begin
        held_waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hold_take) begin
      held_tag <= resp_tag;
      for (int t = 0; t < THREADS; t++) begin
        held_data[t] <= extract_load(tag_op[resp_tag], resp_data[t], tag_byte[resp_tag][t]);
      end
    end
  end

  // Tag table updates
  logic count_up;
  logic count_down;
  lsu_tag_t down_tag;

  assign count_up   = line_sent && sent_counts;
  assign count_down = (finish && !stage_shared) || hold_take;
  assign down_tag   = hold_take ? resp_tag : stage_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
      tag_count <= '0;
      tag_sent <= '0;
      tag_shared <= '0;
      tag_single <= '0;
      tags_used <= '0;
    end else begin
      if (alloc_valid) begin
        tag_valid[free_tag] <= 1'b1;
        tag_count[free_tag] <= '0;
        tag_sent[free_tag] <= 1'b0;
        tag_shared[free_tag] <= alloc_shared;
        tag_single[free_tag] <= alloc_single;
      end
      if (!(count_up && count_down && sent_tag == down_tag)) begin
        if (count_up) begin
          tag_count[sent_tag] <= tag_count[sent_tag] + 1'b1;
        end
        if (count_down) begin
          tag_count[down_tag] <= tag_count[down_tag] - 1'b1;
        end
      end
      if (line_sent && sent_last) begin
        tag_sent[sent_tag] <= 1'b1;
      end
      if (finish && stage_shared) begin
        tag_shared[stage_tag] <= 1'b0;
      end
      if (done_load) begin
        tag_valid[complete_tag] <= 1'b0;
      end
      tags_used <= tags_used + TAG_COUNT_W'(alloc_valid) - TAG_COUNT_W'(done_load);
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
  assign mark_warp  = tag_done[miss_tag].warp;
  assign mark_rd    = tag_done[miss_tag].rd;

  // Bus errors, reported once the response has passed the stage, with the
  // lowest thread of the failing line
  assign bus_error      = finish && stage_err;
  assign bus_error_warp = tag_done[stage_tag].warp;
  assign bus_error_pc   = tag_done[stage_tag].pc;
  assign bus_error_lane = thread_number(first_thread(stage_mask));

endmodule
