// Collectors and dispatch registers of the MRF. R2 hands an instruction to a
// collector when it must read the MRF (or follows one of its warp there, or is
// a memory instruction) and to one of its lane's two dispatch registers
// otherwise. The ready toward R2 is computed from our own flops: a lane that
// waited last cycle has its need for a collector registered, and a new offer
// is taken only when both a collector and a dispatch register are free.
module aby_mrf_collect
  import aby_pkg::*;
  import aby_mrf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [6:0] rows_per_warp,
  aby_operand_if.dst operand,
  input logic [WARPS-1:0][MRF_WRITTEN_REGS-1:0][BEATS-1:0] written,
  input logic [MRF_WQ_DEPTH-1:0] wq_entry_valid,
  input warp_t [MRF_WQ_DEPTH-1:0] wq_entry_warp,
  input reg_t [MRF_WQ_DEPTH-1:0] wq_entry_rd,
  input logic exec_lsu_busy,
  input warp_t exec_lsu_warp,
  input logic [MRF_WRITE_PORTS-1:0] push,
  input warp_t [MRF_WRITE_PORTS-1:0] push_warp,
  input reg_t [MRF_WRITE_PORTS-1:0] push_rd,
  input logic [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] read_grant,
  input logic [MRF_BANKS-1:0] ret_valid,
  input mrf_holder_t [MRF_BANKS-1:0] ret_holder,
  input logic [MRF_BANKS-1:0][MRF_SOURCE_W-1:0] ret_source,
  input beat_t [MRF_BANKS-1:0] ret_beat,
  input lane_data_t [MRF_BANKS-1:0] bank_rdata,
  input logic [MRF_HOLDERS-1:0] hold_release,
  input logic [MRF_HOLDERS-1:0] hold_advance,
  output logic [MRF_HOLDERS-1:0] hold_valid,
  output issue_t [MRF_HOLDERS-1:0] hold_inst,
  output warp_t [MRF_HOLDERS-1:0] hold_warp,
  output reg_t [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] hold_src,
  output beat_t [MRF_HOLDERS-1:0] hold_beat,
  output logic [MRF_HOLDERS-1:0][MRF_SOURCES-1:0][BEATS-1:0] hold_pend,
  output mrf_row_t [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] hold_row,
  output mrf_bank_t [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] hold_bank,
  output warp_data_t [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] hold_data,
  output logic [MRF_HOLDERS-1:0][MRF_HOLDERS-1:0] older,
  output logic [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] req,
  output logic [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] req_blocked,
  output beat_t [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] req_beat,
  output logic any_blocked,
  output logic [ISSUE_W-1:0] accept,
  output logic [ISSUE_W-1:0] accept_collector,
  output mrf_holder_t [ISSUE_W-1:0] accept_holder,
  output logic [ISSUE_W-1:0][MRF_SOURCES-1:0][BEATS-1:0] accept_pend
);

  localparam int unsigned SOURCES = MRF_SOURCES;
  localparam int unsigned HOLDERS = MRF_HOLDERS;
  localparam int unsigned NB_W = MRF_BANK_W;
  localparam int unsigned COUNT_W = MRF_COLLECTOR_CNT_W;

  logic [ISSUE_W-1:0] need;
  logic [ISSUE_W-1:0] known_q;
  logic [ISSUE_W-1:0] need_q;

  // Source fields
  reg_t [ISSUE_W-1:0][SOURCES-1:0] in_src;
  logic [ISSUE_W-1:0][SOURCES-1:0] in_src_en;

  always_comb begin
    for (int h = 0; h < HOLDERS; h++) begin
      hold_warp[h] = hold_inst[h].warp;
      hold_src[h]  = {hold_inst[h].uop.rs3, hold_inst[h].uop.rs2, hold_inst[h].uop.rs1};
    end
    for (int i = 0; i < ISSUE_W; i++) begin
      in_src[i] = {operand.inst[i].uop.rs3, operand.inst[i].uop.rs2, operand.inst[i].uop.rs1};
      in_src_en[i] = {
        operand.inst[i].uop.rs3_en, operand.inst[i].uop.rs2_en, operand.inst[i].uop.rs1_en
      };
    end
  end

  // Read requests
  always_comb begin
    any_blocked = 1'b0;
    for (int h = 0; h < HOLDERS; h++) begin
      for (int j = 0; j < SOURCES; j++) begin
        req_blocked[h][j] =
          queued(hold_inst[h].warp, hold_src[h][j], wq_entry_valid, wq_entry_warp, wq_entry_rd);
        req_beat[h][j] = '0;
        for (int b = BEATS - 1; b >= 0; b--) begin
          if (hold_pend[h][j][b]) begin
            req_beat[h][j] = beat_t'(b);
          end
        end
        req[h][j] = hold_valid[h] && (|hold_pend[h][j]) && !req_blocked[h][j];
        if (hold_valid[h] && (|hold_pend[h][j]) && req_blocked[h][j]) begin
          any_blocked = 1'b1;
        end
      end
    end
  end

  // Rows to read per source of an offered instruction
  mrf_row_t [ISSUE_W-1:0][SOURCES-1:0] accept_row;
  mrf_bank_t [ISSUE_W-1:0][SOURCES-1:0] accept_bank;
  warp_data_t [ISSUE_W-1:0][SOURCES-1:0] accept_data;

  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      logic older_collector;
      older_collector = exec_lsu_busy && exec_lsu_warp == operand.inst[i].warp;
      for (int c = 0; c < COLLECTORS; c++) begin
        if (hold_valid[c] && hold_inst[c].warp == operand.inst[i].warp) begin
          older_collector = 1'b1;
        end
      end
      for (int j = 0; j < SOURCES; j++) begin
        reg_t register;
        register = in_src[i][j];
        accept_row[i][j] =
          row_of(operand.inst[i].warp, register[REG_W-1:NB_W], '0, rows_per_warp);
        accept_bank[i][j] = bank_of(operand.inst[i].warp[NB_W-1:0], register[NB_W-1:0]);
        accept_data[i][j] = (in_src_en[i][j] && operand.hit[i][j]) ? operand.data[i][j] : '0;
        for (int b = 0; b < BEATS; b++) begin
          accept_pend[i][j][b] = in_src_en[i][j] && !operand.hit[i][j] &&
                                 written[operand.inst[i].warp][register][b] &&
                                 (|beat_mask_slice(operand.inst[i].mask, beat_t'(b)));
        end
      end
      // A memory instruction takes a collector even when it reads nothing, and
      // so does work behind one, so that a memory instruction the load-store
      // unit refuses never holds up the dispatch registers. The load-store
      // dispatch flop counts as such a holder.
      need[i] = older_collector || (|accept_pend[i]) || operand.inst[i].uop.unit == UNIT_LSU;
    end
  end

  // Free collectors and dispatch registers, from flops
  logic [COUNT_W-1:0] free_count;
  mrf_holder_t [ISSUE_W-1:0] free_collector;
  logic [ISSUE_W-1:0] direct_free;
  mrf_holder_t [ISSUE_W-1:0] direct_pick;

  always_comb begin
    free_count = '0;
    free_collector = '0;
    for (int c = 0; c < COLLECTORS; c++) begin
      if (!hold_valid[c]) begin
        for (int i = 0; i < ISSUE_W; i++) begin
          if (free_count == COUNT_W'(i)) begin
            free_collector[i] = mrf_holder_t'(c);
          end
        end
        free_count = free_count + 1'b1;
      end
    end
    for (int i = 0; i < ISSUE_W; i++) begin
      direct_free[i] = 1'b0;
      direct_pick[i] = direct_holder(i, 0);
      for (int k = MRF_DIRECT_PER_LANE - 1; k >= 0; k--) begin
        if (!hold_valid[direct_holder(i, k)]) begin
          direct_free[i] = 1'b1;
          direct_pick[i] = direct_holder(i, k);
        end
      end
    end
  end

  // Collector for each lane. With one collector free and both lanes known to
  // wait for it, the lanes take turns.
  logic [ISSUE_W-1:0] collector_ok;
  mrf_holder_t [ISSUE_W-1:0] lane_collector;

  if (ISSUE_W > 1) begin : g_two_lanes
    logic [ISSUE_W-1:0] waiting;
    logic single_free;
    logic second_first;
    logic turn_q;

    assign waiting = known_q & need_q;
    assign single_free = free_count == COUNT_W'(1);

    assign second_first = waiting[1] && (!waiting[0] || turn_q);
    assign collector_ok[0] = free_count > COUNT_W'(1) || (single_free && !second_first);
    assign collector_ok[1] = free_count > COUNT_W'(1) || (single_free && second_first);
    assign lane_collector[0] = free_collector[0];
    assign lane_collector[1] = (free_count > COUNT_W'(1)) ? free_collector[1] : free_collector[0];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        turn_q <= 1'b0;
      end else if (single_free && waiting[0] && waiting[1]) begin
        turn_q <= !turn_q;
      end
    end
  end else begin : g_one_lane
    assign collector_ok[0] = free_count != '0;
    assign lane_collector[0] = free_collector[0];
  end

  // Acceptance from R2
  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      if (known_q[i]) begin
        operand.ready[i] = need_q[i] ? collector_ok[i] : direct_free[i];
        accept_collector[i] = need_q[i];
      end else begin
        operand.ready[i] = collector_ok[i] && direct_free[i];
        accept_collector[i] = need[i];
      end
      accept_holder[i] = accept_collector[i] ? lane_collector[i] : direct_pick[i];
      accept[i] = operand.valid[i] && operand.ready[i];
    end
  end

  // The need of a waiting offer only ever falls while it waits (an older
  // collector of its warp can leave, and none can arrive), so a collector
  // taken for a need that has gone is merely spare. A write of a missed
  // source accepted in this cycle sets its written bit only for the next, so
  // it counts as a need now.
  logic [ISSUE_W-1:0] need_rising;

  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      need_rising[i] = 1'b0;
      for (int k = 0; k < MRF_WRITE_PORTS; k++) begin
        for (int j = 0; j < SOURCES; j++) begin
          if (push[k] && push_warp[k] == operand.inst[i].warp && push_rd[k] == in_src[i][j] &&
              in_src_en[i][j] && !operand.hit[i][j]) begin
            need_rising[i] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      known_q <= '0;
      need_q  <= '0;
    end else begin
      known_q <= operand.valid & ~operand.ready;
      need_q  <= need | need_rising;
    end
  end

  // Holder state. Only collectors read, so only they keep pending rows.
  logic [COLLECTORS-1:0][SOURCES-1:0][BEATS-1:0] pend_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= '0;
      hold_beat  <= '0;
      pend_q     <= '0;
    end else begin
      for (int h = 0; h < HOLDERS; h++) begin
        if (hold_release[h]) begin
          hold_valid[h] <= 1'b0;
          hold_beat[h]  <= '0;
        end else if (hold_advance[h]) begin
          hold_beat[h] <= hold_beat[h] + 1'b1;
        end
      end
      for (int c = 0; c < COLLECTORS; c++) begin
        for (int j = 0; j < SOURCES; j++) begin
          if (read_grant[c][j]) begin
            pend_q[c][j][req_beat[c][j]] <= 1'b0;
          end
        end
      end
      for (int i = 0; i < ISSUE_W; i++) begin
        if (accept[i]) begin
          hold_valid[accept_holder[i]] <= 1'b1;
          hold_beat[accept_holder[i]]  <= '0;
          if (accept_collector[i]) begin
            pend_q[accept_holder[i][$clog2(COLLECTORS)-1:0]] <= accept_pend[i];
          end
        end
      end
    end
  end

  assign hold_pend[COLLECTORS-1:0] = pend_q;
  assign hold_pend[HOLDERS-1:COLLECTORS] = '0;

  // Age order: a new holder is younger than every other, lane 0 before lane 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older <= '0;
    end else begin
      for (int i = 0; i < ISSUE_W; i++) begin
        if (accept[i]) begin
          for (int k = 0; k < HOLDERS; k++) begin
            older[k][accept_holder[i]] <= (k != int'(accept_holder[i]));
            older[accept_holder[i]][k] <= 1'b0;
          end
        end
      end
    end
  end

  // Payload loads. In an offer's first cycle the payload goes into both of
  // its lane's candidates, a collector and a dispatch register, so that the
  // wide write enables need only the ready and not the need for a collector,
  // which comes late through the written bits. The holder not taken stays free.
  logic [ISSUE_W-1:0][HOLDERS-1:0] payload_load;

  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      for (int h = 0; h < HOLDERS; h++) begin
        if (known_q[i]) begin
          payload_load[i][h] = accept[i] && accept_holder[i] == mrf_holder_t'(h);
        end else begin
          payload_load[i][h] = accept[i] && (lane_collector[i] == mrf_holder_t'(h) ||
                                             direct_pick[i] == mrf_holder_t'(h));
        end
      end
    end
  end

  // Holder payload, clock-enabled so that free holders do not toggle
  always_ff @(posedge clk) begin
    for (int h = 0; h < HOLDERS; h++) begin
      for (int i = 0; i < ISSUE_W; i++) begin
        if (payload_load[i][h]) begin
          hold_inst[h] <= operand.inst[i];
          hold_row[h]  <= accept_row[i];
          hold_bank[h] <= accept_bank[i];
          hold_data[h] <= accept_data[i];
        end
      end
      for (int j = 0; j < SOURCES; j++) begin
        for (int b = 0; b < MRF_BANKS; b++) begin
          if (ret_valid[b] && ret_holder[b] == mrf_holder_t'(h) &&
              ret_source[b] == MRF_SOURCE_W'(j)) begin
            hold_data[h][j][int'(ret_beat[b])*LANES+:LANES] <= bank_rdata[b];
          end
        end
      end
    end
  end

endmodule
