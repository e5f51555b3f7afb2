// RFC side of the MRF write queue. The flush walker, the R2 pushes and the
// four write-back ports compete for the two write-queue ports in that order,
// and a writer that needs more room than is left is refused while later ones
// may still go. The granted register, mask and cause are registered onto the
// ports, the push stage reads the entry a sent register comes from, and the
// data follows from a register one cycle after the push.
module aby_rfc_queue
  import aby_pkg::*;
  import aby_rfc_pkg::*;
(
    input  logic                                              clk,
    input  logic                                              rst_n,
           aby_mrfwr_if.src                                   mrfwr0,
           aby_mrfwr_if.src                                   mrfwr1,
    input  warp_t           [ RFC_SLOTS-1:0]                  owner,
    input  logic                                              flush_busy,
    input  rfc_slot_t                                         flush_slot,
    input  logic                                              flush_drop,
    input  rfc_entry_t                                        flush_index,
    input  rfc_entry_mask_t [ RFC_SLOTS-1:0]                  valid,
    input  rfc_entry_mask_t [ RFC_SLOTS-1:0]                  dirty,
    input  reg_t            [ RFC_SLOTS-1:0][RFC_ENTRIES-1:0] tag,
    input  mask_t           [ RFC_SLOTS-1:0][RFC_ENTRIES-1:0] dead,
    input  mask_t           [ RFC_SLOTS-1:0][RFC_ENTRIES-1:0] filled,
    input  issue_t          [   ISSUE_W-1:0]                  r2_inst,
    input  logic            [   ISSUE_W-1:0]                  r2_wb_need,
    input  rfc_entry_t      [   ISSUE_W-1:0]                  r2_wb_entry,
    input  logic            [ RFC_PORTS-1:0]                  w_valid,
    input  warp_t           [ RFC_PORTS-1:0]                  w_warp,
    input  reg_t            [ RFC_PORTS-1:0]                  w_rd,
    input  beat_t           [ RFC_PORTS-1:0]                  w_beat,
    input  seq_t            [ RFC_PORTS-1:0]                  w_seq,
    input  logic            [ RFC_PORTS-1:0]                  w_fma_acc,
    input  logic            [ RFC_PORTS-1:0]                  w_global_load,
    input  lane_data_t      [ RFC_PORTS-1:0]                  w_data,
    input  logic            [ RFC_PORTS-1:0]                  w_slot_ok,
    input  rfc_slot_t       [ RFC_PORTS-1:0]                  w_slot,
    input  rfc_wb_kind_e    [ RFC_PORTS-1:0]                  w_kind,
    input  mask_t           [ RFC_PORTS-1:0]                  w_threads,
    input  logic            [ RFC_PORTS-1:0]                  w_victim_found,
    input  rfc_entry_t      [ RFC_PORTS-1:0]                  w_victim,
    input  logic            [ RFC_PORTS-1:0]                  w_victim_valid,
    input  logic            [ RFC_PORTS-1:0]                  w_victim_dirty,
    input  reg_t            [ RFC_PORTS-1:0]                  w_victim_tag,
    input  mask_t           [ RFC_PORTS-1:0]                  w_victim_threads,
    input  warp_data_t      [RFC_WRITES-1:0]                  push_read,
    output logic                                              flush_grant,
    output logic                                              flush_step,
    output rfc_entry_t                                        flush_entry,
    output logic            [   ISSUE_W-1:0]                  r2_wb_grant,
    output logic            [ RFC_PORTS-1:0]                  w_grant,
    output logic            [RFC_WRITES-1:0]                  wr_valid,
    output logic            [RFC_WRITES-1:0]                  wr_from_entry,
    output rfc_slot_t       [RFC_WRITES-1:0]                  wr_slot,
    output rfc_entry_t      [RFC_WRITES-1:0]                  wr_entry,
    output logic            [RFC_WRITES-1:0][            1:0] wr_port,
    output mrfwr_cause_e    [RFC_WRITES-1:0]                  wr_cause,
    output logic            [RFC_WRITES-1:0]                  push_valid,
    output logic            [RFC_WRITES-1:0]                  push_from_entry,
    output rfc_slot_t       [RFC_WRITES-1:0]                  push_slot,
    output rfc_entry_t      [RFC_WRITES-1:0]                  push_entry
);

  localparam int unsigned PORTS = RFC_PORTS;
  localparam int unsigned LSU_PORT = int'(UNIT_LSU);
  localparam int unsigned WRITES = RFC_WRITES;
  localparam int unsigned WRITERS = 1 + ISSUE_W + PORTS;
  localparam int unsigned COUNT_BITS = RFC_COUNT_BITS;

  typedef logic [WRITERS-1:0] writer_mask_t;
  typedef logic [WRITERS-1:0][1:0] writer_start_t;

  function automatic mask_t live_threads(rfc_slot_t s, rfc_entry_t e);
    return filled[s][e] & ~dead[s][e];
  endfunction

  // Writers
  logic flush_active;
  logic flush_need;
  writer_mask_t writer_need;
  logic [WRITERS-1:0][1:0] writer_demand;
  writer_mask_t writer_grant;
  writer_start_t writer_start;
  writer_mask_t writer_from_entry;
  warp_t [WRITERS-1:0] writer_warp;
  reg_t [WRITERS-1:0] writer_rd;
  beat_t [WRITERS-1:0] writer_beat;
  mask_t [WRITERS-1:0] writer_threads;
  rfc_slot_t [WRITERS-1:0] writer_slot;
  rfc_entry_t [WRITERS-1:0] writer_entry;
  logic [WRITERS-1:0][1:0] writer_port;
  seq_t [WRITERS-1:0] writer_seq;
  mrfwr_cause_e [WRITERS-1:0] writer_cause;

  always_comb begin
    flush_active = flush_busy && !flush_drop;
    flush_entry = flush_index;
    flush_need = flush_active && valid[flush_slot][flush_entry] && dirty[flush_slot][flush_entry];

    writer_need = '0;
    writer_demand = '0;
    writer_from_entry = '0;
    writer_warp = '0;
    writer_rd = '0;
    writer_beat = '0;
    writer_threads = '0;
    writer_slot = '0;
    writer_entry = '0;
    writer_port = '0;
    writer_seq = '0;
    writer_cause = {WRITERS{MRFWR_FLUSH}};

    // Flush walker, one entry per cycle
    writer_need[0] = flush_need;
    writer_demand[0] = 2'(BEATS);
    writer_from_entry[0] = 1'b1;
    writer_warp[0] = owner[flush_slot];
    writer_rd[0] = tag[flush_slot][flush_entry];
    writer_threads[0] = live_threads(flush_slot, flush_entry);
    writer_slot[0] = flush_slot;
    writer_entry[0] = flush_entry;

    // Entries leaving at R2 for a load or a merge
    for (int i = 0; i < ISSUE_W; i++) begin
      writer_need[1+i] = r2_wb_need[i];
      writer_demand[1+i] = 2'(BEATS);
      writer_from_entry[1+i] = 1'b1;
      writer_warp[1+i] = r2_inst[i].warp;
      writer_rd[1+i] = tag[r2_inst[i].slot][r2_wb_entry[i]];
      writer_threads[1+i] = live_threads(r2_inst[i].slot, r2_wb_entry[i]);
      writer_slot[1+i] = r2_inst[i].slot;
      writer_entry[1+i] = r2_wb_entry[i];
      writer_cause[1+i] = MRFWR_SPILL;
    end

    // Results: a dirty victim is written back, a direct write takes one beat
    for (int p = 0; p < PORTS; p++) begin
      int w;
      w = 1 + ISSUE_W + p;
      writer_need[w] = w_valid[p] && (w_kind[p] != WB_ALLOC || w_victim_found[p]);
      writer_warp[w] = w_warp[p];
      writer_slot[w] = w_slot[p];
      if (w_kind[p] == WB_ALLOC) begin
        writer_demand[w] = (w_victim_valid[p] && w_victim_dirty[p]) ? 2'(BEATS) : 2'd0;
        writer_from_entry[w] = 1'b1;
        writer_rd[w] = w_victim_tag[p];
        writer_threads[w] = w_victim_threads[p];
        writer_entry[w] = w_victim[p];
        writer_cause[w] = MRFWR_EVICT;
      end else begin
        writer_demand[w] = (w_kind[p] == WB_DIRECT) ? 2'd1 : 2'd0;
        writer_rd[w] = w_rd[p];
        writer_beat[w] = w_beat[p];
        writer_threads[w] = w_threads[p];
        writer_port[w] = 2'(p);
        writer_seq[w] = w_seq[p];
        if (p == LSU_PORT && w_global_load[p]) begin
          writer_cause[w] = MRFWR_LOAD;
        end else if (!w_slot_ok[p]) begin
          writer_cause[w] = MRFWR_UNCACHED;
        end else if (w_fma_acc[p]) begin
          writer_cause[w] = MRFWR_ACCUM;
        end else begin
          writer_cause[w] = MRFWR_PARTIAL;
        end
      end
    end
  end

  // Grants for a given room, in writer order
  function automatic void grant_in_order(input logic [1:0] room, output writer_mask_t grant,
                                         output writer_start_t start);
    logic [1:0] used;
    used  = '0;
    grant = '0;
    start = '0;
    for (int w = 0; w < WRITERS; w++) begin
      start[w] = used;
      if (writer_need[w] && {1'b0, used} + {1'b0, writer_demand[w]} <= {1'b0, room}) begin
        grant[w] = 1'b1;
        used = used + writer_demand[w];
      end
    end
  endfunction

  // The readies are credits that the write queue registered, but they reach
  // us late in the cycle. So the grants are worked out for one place and for
  // two from our own flops, and the readies only pick between them.
  always_comb begin
    writer_grant = '0;
    writer_start = '0;
    if (BEATS == 1) begin
      // With one beat a writer needs one place or none, so it goes when fewer
      // earlier writers need a place than there is room
      for (int w = 0; w < WRITERS; w++) begin
        logic [ COUNT_BITS-1:0] earlier;
        logic [RFC_COUNT_W-1:0] places;
        earlier = '0;
        for (int v = 0; v < w; v++) begin
          earlier[v] = writer_need[v] && writer_demand[v] != '0;
        end
        places = rfc_count_ones(earlier);
        writer_start[w] = places[1:0];
        writer_grant[w] = writer_need[w] &&
                          (writer_demand[w] == '0 || (places == '0 && mrfwr0.ready) ||
                           (places == RFC_COUNT_W'(1) && mrfwr1.ready));
      end
    end else begin
      // With two beats an entry needs both places
      writer_mask_t  grant_one;
      writer_mask_t  grant_two;
      writer_start_t start_one;
      writer_start_t start_two;
      writer_mask_t  grant_none;
      writer_start_t start_none;
      grant_in_order(2'd0, grant_none, start_none);
      grant_in_order(2'd1, grant_one, start_one);
      grant_in_order(2'd2, grant_two, start_two);
      if (mrfwr1.ready) begin
        writer_grant = grant_two;
        writer_start = start_two;
      end else if (mrfwr0.ready) begin
        writer_grant = grant_one;
        writer_start = start_one;
      end else begin
        writer_grant = grant_none;
        writer_start = start_none;
      end
    end
  end

  // Write-queue ports from the granted writers
  lane_mask_t [WRITES-1:0] wr_mask;
  warp_t [WRITES-1:0] wr_warp;
  reg_t [WRITES-1:0] wr_rd;
  beat_t [WRITES-1:0] wr_beat;
  seq_t [WRITES-1:0] wr_seq;

  always_comb begin
    wr_valid = '0;
    wr_warp = '0;
    wr_rd = '0;
    wr_beat = '0;
    wr_mask = '0;
    wr_seq = '0;
    wr_cause = {WRITES{MRFWR_FLUSH}};
    wr_from_entry = '0;
    wr_slot = '0;
    wr_entry = '0;
    wr_port = '0;
    for (int q = 0; q < WRITES; q++) begin
      for (int w = 0; w < WRITERS; w++) begin
        beat_t beat;
        beat = writer_from_entry[w] ? beat_t'(q - int'(writer_start[w])) : writer_beat[w];
        if (writer_grant[w] && int'(writer_start[w]) <= q &&
            q < int'(writer_start[w]) + int'(writer_demand[w])) begin
          wr_valid[q] = 1'b1;
          wr_warp[q] = wr_warp[q] | writer_warp[w];
          wr_rd[q] = wr_rd[q] | writer_rd[w];
          wr_beat[q] = wr_beat[q] | beat;
          wr_mask[q] = wr_mask[q] | beat_mask_slice(writer_threads[w], beat);
          wr_seq[q] = wr_seq[q] | writer_seq[w];
          wr_cause[q] = writer_cause[w];
          wr_from_entry[q] = wr_from_entry[q] | writer_from_entry[w];
          wr_slot[q] = wr_slot[q] | writer_slot[w];
          wr_entry[q] = wr_entry[q] | writer_entry[w];
          wr_port[q] = wr_port[q] | writer_port[w];
        end
      end
    end
  end

  always_comb begin
    flush_grant = writer_grant[0];
    flush_step = flush_active && (!flush_need || flush_grant);
    r2_wb_grant = writer_grant[1+:ISSUE_W];
    w_grant = writer_grant[1+ISSUE_W+:PORTS];
  end

  // Push stage. The ports take the register from here, a cycle after the
  // grant, and the entry is read here for the data register. Entries read
  // here cannot have changed since the grant, because every data write lands
  // a cycle late and the grant cycle's hits never touch a sent entry.
  warp_t [WRITES-1:0] push_warp;
  reg_t [WRITES-1:0] push_rd;
  beat_t [WRITES-1:0] push_beat;
  lane_mask_t [WRITES-1:0] push_mask;
  seq_t [WRITES-1:0] push_seq;
  mrfwr_cause_e [WRITES-1:0] push_cause;
  lane_data_t [WRITES-1:0] push_result;
  lane_data_t [WRITES-1:0] push_data;
  lane_data_t [WRITES-1:0] send_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_valid <= '0;
    end else begin
      push_valid <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < WRITES; q++) begin
      if (wr_valid[q]) begin
        push_from_entry[q] <= wr_from_entry[q];
        push_slot[q] <= wr_slot[q];
        push_entry[q] <= wr_entry[q];
        push_warp[q] <= wr_warp[q];
        push_rd[q] <= wr_rd[q];
        push_beat[q] <= wr_beat[q];
        push_mask[q] <= wr_mask[q];
        push_seq[q] <= wr_seq[q];
        push_cause[q] <= wr_cause[q];
        push_result[q] <= w_data[wr_port[q]];
      end
    end
  end

  always_comb begin
    for (int q = 0; q < WRITES; q++) begin
      push_data[q] = push_from_entry[q] ? beat_data_slice(push_read[q], push_beat[q]) :
          push_result[q];
    end
  end

  always_ff @(posedge clk) begin
    for (int q = 0; q < WRITES; q++) begin
      if (push_valid[q]) begin
        send_data[q] <= push_data[q];
      end
    end
  end

  assign mrfwr0.valid = push_valid[0];
  assign mrfwr0.warp = push_warp[0];
  assign mrfwr0.rd = push_rd[0];
  assign mrfwr0.beat = push_beat[0];
  assign mrfwr0.mask = push_mask[0];
  assign mrfwr0.data = send_data[0];
  assign mrfwr0.seq = push_seq[0];
  assign mrfwr0.cause = push_cause[0];
  assign mrfwr1.valid = push_valid[1];
  assign mrfwr1.warp = push_warp[1];
  assign mrfwr1.rd = push_rd[1];
  assign mrfwr1.beat = push_beat[1];
  assign mrfwr1.mask = push_mask[1];
  assign mrfwr1.data = send_data[1];
  assign mrfwr1.seq = push_seq[1];
  assign mrfwr1.cause = push_cause[1];

endmodule
