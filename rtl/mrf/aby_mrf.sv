// Main register file. Instructions from R2 wait in collectors or dispatch
// registers, collectors read their sources from the banks in competition with
// the write queue, and each unit is fed from a dispatch flop loaded in issue
// order per warp. A read of a register with a queued write waits until that
// write is in a bank.
module aby_mrf
  import aby_pkg::*;
  import aby_mrf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  aby_ctx_if.unit ctx,
  aby_launch_if.sink launch,
  aby_operand_if.dst operand,
  aby_exec_if.src exec_alu,
  aby_exec_if.src exec_fpu,
  aby_exec_if.src exec_div,
  aby_exec_if.src exec_lsu,
  aby_mrfwr_if.dst wr_rfc0,
  aby_mrfwr_if.dst wr_rfc1,
  aby_mrfwr_if.dst wr_lsu,
  aby_mrfwr_if.dst wr_ctrl,
  aby_wq_if.mrf wq,
  aby_count_if.mrf count,
  aby_debug_if.mrf dbg
);

  localparam int unsigned WQ_DEPTH = MRF_WQ_DEPTH;
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH) + 1;
  localparam int unsigned NB = MRF_BANKS;
  localparam int unsigned HOLDERS = MRF_HOLDERS;
  localparam int unsigned SOURCES = MRF_SOURCES;
  localparam int unsigned UNITS = MRF_UNITS;
  localparam int unsigned PHYS_PER_BANK = MRF_PHYS_BANKS / MRF_BANKS;

  // Write queue, one head per logical bank
  logic [NB-1:0] wq_head_valid;
  warp_t [NB-1:0] wq_head_warp;
  reg_t [NB-1:0] wq_head_rd;
  beat_t [NB-1:0] wq_head_beat;
  lane_mask_t [NB-1:0] wq_head_enable;
  lane_data_t [NB-1:0] wq_head_data;
  logic [NB-1:0] wq_head_pop;
  logic [WQ_DEPTH-1:0] wq_entry_valid;
  warp_t [WQ_DEPTH-1:0] wq_entry_warp;
  reg_t [WQ_DEPTH-1:0] wq_entry_rd;
  logic [WQ_COUNT_W-1:0] wq_count;
  logic [WARPS-1:0][MRF_WRITTEN_REGS-1:0][BEATS-1:0] written;
  logic [WARPS-1:0] wq_busy;

  aby_mrf_wq #(
    .DEPTH(WQ_DEPTH)
  ) u_wq (
    .clk        (clk),
    .rst_n      (rst_n),
    .launch     (launch),
    .wr_rfc0    (wr_rfc0),
    .wr_rfc1    (wr_rfc1),
    .wr_lsu     (wr_lsu),
    .wr_ctrl    (wr_ctrl),
    .head_valid (wq_head_valid),
    .head_warp  (wq_head_warp),
    .head_rd    (wq_head_rd),
    .head_beat  (wq_head_beat),
    .head_enable(wq_head_enable),
    .head_data  (wq_head_data),
    .head_pop   (wq_head_pop),
    .entry_valid(wq_entry_valid),
    .entry_warp (wq_entry_warp),
    .entry_rd   (wq_entry_rd),
    .count      (wq_count),
    .busy       (wq_busy),
    .written    (written)
  );

  // Writes accepted by the queue in this cycle
  logic [MRF_WRITE_PORTS-1:0] push;
  warp_t [MRF_WRITE_PORTS-1:0] push_warp;
  reg_t [MRF_WRITE_PORTS-1:0] push_rd;

  // The RFC ports push on a credit given the cycle before, so their valid is the push
  assign push = {
    wr_ctrl.valid && wr_ctrl.ready,
    wr_lsu.valid && wr_lsu.ready,
    wr_rfc1.valid,
    wr_rfc0.valid
  };
  assign push_warp = {wr_ctrl.warp, wr_lsu.warp, wr_rfc1.warp, wr_rfc0.warp};
  assign push_rd = {wr_ctrl.rd, wr_lsu.rd, wr_rfc1.rd, wr_rfc0.rd};

  // Busy bits from a flop. A warp also counts as busy in the cycle after a
  // push is accepted for it, which covers the entry until the queue's own
  // view has it, so the registered bits never fall before the entries go.
  logic [WARPS-1:0] wq_busy_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wq_busy_q <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        wq_busy_q[w] <= wq_busy[w];
        for (int k = 0; k < MRF_WRITE_PORTS; k++) begin
          if (push[k] && push_warp[k] == warp_t'(w)) begin
            wq_busy_q[w] <= 1'b1;
          end
        end
      end
    end
  end

  assign wq.busy = wq_busy_q;

  // Seen only by the testbench probes
  // verilator lint_off UNUSEDSIGNAL
  logic [HOLDERS-1:0][SOURCES-1:0] req_blocked;
  logic [ISSUE_W-1:0] accept_collector;
  logic write_first;
  logic [NB-1:0] read_any;
  logic [HOLDERS-1:0] eligible;
  logic [UNITS-1:0] unit_ready;
  // verilator lint_on UNUSEDSIGNAL

  // Collectors and dispatch registers
  logic [HOLDERS-1:0] hold_valid;
  issue_t [HOLDERS-1:0] hold_inst;
  warp_t [HOLDERS-1:0] hold_warp;
  reg_t [HOLDERS-1:0][SOURCES-1:0] hold_src;
  beat_t [HOLDERS-1:0] hold_beat;
  logic [HOLDERS-1:0][SOURCES-1:0][BEATS-1:0] hold_pend;
  mrf_row_t [HOLDERS-1:0][SOURCES-1:0] hold_row;
  mrf_bank_t [HOLDERS-1:0][SOURCES-1:0] hold_bank;
  warp_data_t [HOLDERS-1:0][SOURCES-1:0] hold_data;
  logic [HOLDERS-1:0][HOLDERS-1:0] older;
  logic [HOLDERS-1:0][SOURCES-1:0] req;
  beat_t [HOLDERS-1:0][SOURCES-1:0] req_beat;
  logic any_blocked;
  logic [ISSUE_W-1:0] accept;
  mrf_holder_t [ISSUE_W-1:0] accept_holder;
  logic [ISSUE_W-1:0][SOURCES-1:0][BEATS-1:0] accept_pend;
  logic [HOLDERS-1:0][SOURCES-1:0] read_grant;
  logic [NB-1:0] ret_valid;
  logic [NB-1:0] ret_dbg;
  mrf_holder_t [NB-1:0] ret_holder;
  logic [NB-1:0][MRF_SOURCE_W-1:0] ret_source;
  beat_t [NB-1:0] ret_beat;
  lane_data_t [NB-1:0] bank_rdata;
  logic [HOLDERS-1:0] hold_release;
  logic [HOLDERS-1:0] hold_advance;
  logic exec_lsu_busy;
  warp_t exec_lsu_warp;

  aby_mrf_collect u_collect (
    .clk             (clk),
    .rst_n           (rst_n),
    .rows_per_warp   (ctx.kparam.rows_per_warp),
    .operand         (operand),
    .written         (written),
    .wq_entry_valid  (wq_entry_valid),
    .wq_entry_warp   (wq_entry_warp),
    .wq_entry_rd     (wq_entry_rd),
    .exec_lsu_busy   (exec_lsu_busy),
    .exec_lsu_warp   (exec_lsu_warp),
    .push            (push),
    .push_warp       (push_warp),
    .push_rd         (push_rd),
    .read_grant      (read_grant),
    .ret_valid       (ret_valid),
    .ret_holder      (ret_holder),
    .ret_source      (ret_source),
    .ret_beat        (ret_beat),
    .bank_rdata      (bank_rdata),
    .hold_release    (hold_release),
    .hold_advance    (hold_advance),
    .hold_valid      (hold_valid),
    .hold_inst       (hold_inst),
    .hold_warp       (hold_warp),
    .hold_src        (hold_src),
    .hold_beat       (hold_beat),
    .hold_pend       (hold_pend),
    .hold_row        (hold_row),
    .hold_bank       (hold_bank),
    .hold_data       (hold_data),
    .older           (older),
    .req             (req),
    .req_blocked     (req_blocked),
    .req_beat        (req_beat),
    .any_blocked     (any_blocked),
    .accept          (accept),
    .accept_collector(accept_collector),
    .accept_holder   (accept_holder),
    .accept_pend     (accept_pend)
  );

  // Debug reads
  logic dbg_want;
  mrf_bank_t dbg_bank;
  mrf_row_t dbg_row;
  lane_mask_t dbg_lane_en;
  logic [NB-1:0] dbg_grant;

  aby_mrf_debug u_debug (
    .clk           (clk),
    .rst_n         (rst_n),
    .rows_per_warp (ctx.kparam.rows_per_warp),
    .dbg           (dbg),
    .written       (written),
    .wq_entry_valid(wq_entry_valid),
    .wq_entry_warp (wq_entry_warp),
    .wq_entry_rd   (wq_entry_rd),
    .dbg_grant     (dbg_grant),
    .ret_dbg       (ret_dbg),
    .bank_rdata    (bank_rdata),
    .dbg_want      (dbg_want),
    .dbg_bank      (dbg_bank),
    .dbg_row       (dbg_row),
    .dbg_lane_en   (dbg_lane_en)
  );

  // Bank arbitration
  logic [NB-1:0] write_req;
  logic [NB-1:0] write_grant;
  lane_mask_t [NB-1:0] bank_lane_en;
  logic [NB-1:0] bank_we;
  mrf_row_t [NB-1:0] bank_row;

  aby_mrf_arbiter u_arbiter (
    .clk           (clk),
    .rst_n         (rst_n),
    .rows_per_warp (ctx.kparam.rows_per_warp),
    .wq_count      (wq_count),
    .wq_head_valid (wq_head_valid),
    .wq_head_warp  (wq_head_warp),
    .wq_head_rd    (wq_head_rd),
    .wq_head_beat  (wq_head_beat),
    .wq_head_enable(wq_head_enable),
    .hold_valid    (hold_valid),
    .hold_inst     (hold_inst),
    .hold_row      (hold_row),
    .hold_bank     (hold_bank),
    .older         (older),
    .req           (req),
    .req_beat      (req_beat),
    .any_blocked   (any_blocked),
    .dbg_want      (dbg_want),
    .dbg_bank      (dbg_bank),
    .dbg_row       (dbg_row),
    .dbg_lane_en   (dbg_lane_en),
    .write_first   (write_first),
    .write_req     (write_req),
    .write_grant   (write_grant),
    .read_any      (read_any),
    .read_grant    (read_grant),
    .dbg_grant     (dbg_grant),
    .bank_lane_en  (bank_lane_en),
    .bank_we       (bank_we),
    .bank_row      (bank_row),
    .ret_valid     (ret_valid),
    .ret_dbg       (ret_dbg),
    .ret_holder    (ret_holder),
    .ret_source    (ret_source),
    .ret_beat      (ret_beat)
  );

  assign wq_head_pop = write_grant;

  // Banks
  for (genvar p = 0; p < MRF_PHYS_BANKS; p++) begin : g_phys
    localparam int unsigned LOGICAL = p / PHYS_PER_BANK;
    localparam int unsigned FIRST_LANE = (p % PHYS_PER_BANK) * MRF_BANK_LANES;

    aby_mrf_bank u_bank (
      .clk    (clk),
      .lane_en(bank_lane_en[LOGICAL][FIRST_LANE+:MRF_BANK_LANES]),
      .we     (bank_we[LOGICAL]),
      .row    (bank_row[LOGICAL]),
      .wdata  (wq_head_data[LOGICAL][FIRST_LANE+:MRF_BANK_LANES]),
      .rdata  (bank_rdata[LOGICAL][FIRST_LANE+:MRF_BANK_LANES])
    );
  end

  // Dispatch
  logic [UNITS-1:0] unit_valid;
  mrf_holder_t [UNITS-1:0] unit_holder;

  aby_mrf_dispatch u_dispatch (
    .clk           (clk),
    .rst_n         (rst_n),
    .hold_valid    (hold_valid),
    .hold_inst     (hold_inst),
    .hold_beat     (hold_beat),
    .hold_pend     (hold_pend),
    .hold_data     (hold_data),
    .older         (older),
    .ret_valid     (ret_valid),
    .ret_holder    (ret_holder),
    .ret_source    (ret_source),
    .ret_beat      (ret_beat),
    .bank_rdata    (bank_rdata),
    .exec_alu      (exec_alu),
    .exec_fpu      (exec_fpu),
    .exec_div      (exec_div),
    .exec_lsu      (exec_lsu),
    .eligible      (eligible),
    .unit_valid    (unit_valid),
    .unit_holder   (unit_holder),
    .unit_ready    (unit_ready),
    .hold_release  (hold_release),
    .hold_advance  (hold_advance),
    .exec_lsu_busy (exec_lsu_busy),
    .exec_lsu_warp (exec_lsu_warp)
  );

  // Counters. An MRF read is one source operand read from the banks, counted
  // at its last row, and an MRF write is one warp register write, counted at
  // its beat-0 row, whatever the number of rows and physical banks it takes.
  // The events are registered and summed a cycle after the arbitration, so
  // the adders stay off the grant path.
  localparam int unsigned READ_EVENTS = HOLDERS * SOURCES;
  localparam int unsigned EVENTS = READ_EVENTS + NB;
  localparam int unsigned EVENT_LEVELS = $clog2(EVENTS);
  localparam int unsigned EVENT_SLOTS = 1 << EVENT_LEVELS;
  localparam int unsigned EVENT_SUM_W = EVENT_LEVELS + 1;

  typedef logic [EVENT_SUM_W-1:0] event_sum_t;

  logic [READ_EVENTS-1:0] read_event_q;
  logic [NB-1:0] write_event_q;
  logic [EVENTS-1:0] conflict_event_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_event_q <= '0;
      write_event_q <= '0;
      conflict_event_q <= '0;
    end else begin
      for (int h = 0; h < HOLDERS; h++) begin
        for (int j = 0; j < SOURCES; j++) begin
          read_event_q[h*SOURCES+j] <= read_grant[h][j] && $countones(hold_pend[h][j]) == 1;
          conflict_event_q[h*SOURCES+j] <= req[h][j] && !read_grant[h][j];
        end
      end
      for (int b = 0; b < NB; b++) begin
        write_event_q[b] <= write_grant[b] && wq_head_beat[b] == '0;
        conflict_event_q[READ_EVENTS+b] <= write_req[b] && !write_grant[b];
      end
    end
  end

  // Ones count as a tree of adders
  function automatic event_sum_t event_count(logic [EVENTS-1:0] events);
    event_sum_t sum[EVENT_LEVELS+1][EVENT_SLOTS];
    sum = '{default: '0};
    for (int i = 0; i < EVENTS; i++) begin
      sum[0][i] = event_sum_t'(events[i]);
    end
    for (int level = 0; level < EVENT_LEVELS; level++) begin
      for (int i = 0; i < (EVENT_SLOTS >> (level + 1)); i++) begin
        sum[level+1][i] = sum[level][2*i] + sum[level][2*i+1];
      end
    end
    return sum[EVENT_LEVELS][0];
  endfunction

  // The sums are registered too, so that the control unit sees flops only
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count.mrf_reads <= '0;
      count.mrf_writes <= '0;
      count.bank_conflicts <= '0;
    end else begin
      count.mrf_reads <= 8'(event_count(EVENTS'(read_event_q)));
      count.mrf_writes <= 8'(event_count(EVENTS'(write_event_q)));
      count.bank_conflicts <= 8'(event_count(conflict_event_q));
    end
  end

endmodule
