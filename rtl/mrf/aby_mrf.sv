// Main register file, operand collectors and dispatch. An instruction that
// must read the MRF takes one of four collectors, whose reads compete with the
// write queue for the logical banks. An instruction whose sources are all RFC
// hits, disabled or unwritten goes to a dispatch register of its issue lane
// instead. Every holder dispatches in issue order within its warp, and a read
// of a register with a queued write waits until that write is in a bank.
module aby_mrf
  import aby_pkg::*;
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
  localparam int unsigned NB_W = $clog2(NB);
  localparam int unsigned HOLDERS = COLLECTORS + ISSUE_W;
  localparam int unsigned HOLDER_W = $clog2(HOLDERS);
  localparam int unsigned SOURCES = 3;
  localparam int unsigned SOURCE_W = 2;
  localparam int unsigned UNITS = 4;
  localparam int unsigned PHYS_PER_BANK = MRF_PHYS_BANKS / MRF_BANKS;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned COLLECTOR_CNT_W = $clog2(COLLECTORS + 1);

  typedef logic [NB_W-1:0] bank_t;
  typedef logic [HOLDER_W-1:0] holder_t;
  typedef logic [MRF_ROW_W-1:0] row_t;

  // Register placement
  typedef logic [REG_W-NB_W-1:0] reg_row_t;

  function automatic row_t row_of(warp_t warp, reg_row_t reg_row, beat_t beat,
                                  logic [6:0] rows_per_warp);
    row_t base;
    row_t offset;
    base   = row_t'(warp) * row_t'(rows_per_warp);
    offset = row_t'(reg_row);
    if (BEATS > 1) begin
      offset = row_t'({offset, beat});
    end
    return base + offset;
  endfunction

  function automatic bank_t bank_of(bank_t warp_low, bank_t reg_low);
    return warp_low + reg_low;
  endfunction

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
    .busy       (wq.busy),
    .written    (written)
  );

  function automatic logic queued(warp_t warp, reg_t register, logic [WQ_DEPTH-1:0] valid,
                                  warp_t [WQ_DEPTH-1:0] warps, reg_t [WQ_DEPTH-1:0] regs);
    logic found;
    found = 1'b0;
    for (int e = 0; e < WQ_DEPTH; e++) begin
      if (valid[e] && warps[e] == warp && regs[e] == register) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  // Holders: collectors first, then one dispatch register per issue lane
  logic [HOLDERS-1:0] hold_valid;
  issue_t [HOLDERS-1:0] hold_inst;
  beat_t [HOLDERS-1:0] hold_beat;
  logic [HOLDERS-1:0][SOURCES-1:0][BEATS-1:0] hold_pend;
  row_t [HOLDERS-1:0][SOURCES-1:0] hold_row;
  bank_t [HOLDERS-1:0][SOURCES-1:0] hold_bank;
  warp_data_t [HOLDERS-1:0][SOURCES-1:0] hold_data;
  logic [HOLDERS-1:0][HOLDERS-1:0] older;
  warp_t [HOLDERS-1:0] hold_warp;
  reg_t [HOLDERS-1:0][SOURCES-1:0] hold_src;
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
  logic [HOLDERS-1:0][SOURCES-1:0] req;
  logic [HOLDERS-1:0][SOURCES-1:0] req_blocked;
  beat_t [HOLDERS-1:0][SOURCES-1:0] req_beat;
  logic any_blocked;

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

  // Debug read request
  logic dbg_pend;
  warp_t dbg_warp;
  reg_t dbg_reg;
  logic [4:0] dbg_lane;
  beat_t dbg_beat;
  logic [LANE_W-1:0] dbg_lane_index;
  bank_t dbg_bank;
  logic dbg_written;
  logic dbg_blocked;
  logic dbg_zero;

  if (BEATS > 1) begin : g_dbg_beat
    assign dbg_beat = beat_t'(dbg_lane >> LANE_W);
  end else begin : g_dbg_one_beat
    assign dbg_beat = '0;
  end
  assign dbg_lane_index = dbg_lane[LANE_W-1:0];
  assign dbg_bank = bank_of(dbg_warp[NB_W-1:0], dbg_reg[NB_W-1:0]);
  assign dbg_written = written[dbg_warp][dbg_reg][dbg_beat];
  assign dbg_blocked = queued(dbg_warp, dbg_reg, wq_entry_valid, wq_entry_warp, wq_entry_rd);
  assign dbg_zero = dbg_pend && !dbg_blocked && !dbg_written;

  // Bank arbitration
  logic write_first;
  logic [NB-1:0] write_req;
  logic [NB-1:0] write_grant;
  logic [NB-1:0] read_any;
  logic [HOLDERS-1:0][SOURCES-1:0] read_grant;
  logic [NB-1:0] dbg_grant;
  logic [NB-1:0][HOLDER_W-1:0] bank_holder;
  logic [NB-1:0][SOURCE_W-1:0] bank_source;
  logic [NB-1:0] bank_read;

  assign write_first = (wq_count > WQ_COUNT_W'(WQ_DEPTH / 2)) || any_blocked;

  always_comb begin
    read_grant = '0;
    read_any = '0;
    bank_holder = '0;
    bank_source = '0;
    bank_read = '0;
    for (int b = 0; b < NB; b++) begin
      write_req[b] = wq_head_valid[b];
    end

    // Oldest holder first, lowest source first within a holder
    for (int h = 0; h < HOLDERS; h++) begin
      for (int j = 0; j < SOURCES; j++) begin
        if (req[h][j]) begin
          read_any[hold_bank[h][j]] = 1'b1;
        end
      end
    end
    for (int b = 0; b < NB; b++) begin
      write_grant[b] = write_req[b] && (write_first || !read_any[b]);
      dbg_grant[b] = dbg_pend && !dbg_blocked && dbg_written && dbg_bank == bank_t'(b) &&
                     !write_req[b] && !read_any[b];
    end
    for (int h = 0; h < HOLDERS; h++) begin
      for (int j = 0; j < SOURCES; j++) begin
        logic beaten;
        beaten = 1'b0;
        for (int k = 0; k < HOLDERS; k++) begin
          for (int i = 0; i < SOURCES; i++) begin
            if (req[k][i] && hold_bank[k][i] == hold_bank[h][j] &&
                ((hold_valid[k] && older[k][h] && k != h) || (k == h && i < j))) begin
              beaten = 1'b1;
            end
          end
        end
        read_grant[h][j] = req[h][j] && !beaten && !write_grant[hold_bank[h][j]];
      end
    end

    // At most one read wins a bank, so the winner's number is an OR
    for (int b = 0; b < NB; b++) begin
      for (int h = 0; h < HOLDERS; h++) begin
        for (int j = 0; j < SOURCES; j++) begin
          if (read_grant[h][j] && hold_bank[h][j] == bank_t'(b)) begin
            bank_read[b]   = 1'b1;
            bank_holder[b] = bank_holder[b] | holder_t'(h);
            bank_source[b] = bank_source[b] | SOURCE_W'(j);
          end
        end
      end
    end
  end

  assign wq_head_pop = write_grant;

  // Bank access per logical bank
  lane_mask_t [NB-1:0] bank_lane_en;
  logic [NB-1:0] bank_we;
  row_t [NB-1:0] bank_row;
  lane_data_t [NB-1:0] bank_rdata;
  beat_t [NB-1:0] bank_beat;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      bank_lane_en[b] = '0;
      bank_we[b] = 1'b0;
      bank_row[b] = '0;
      bank_beat[b] = '0;
      if (write_grant[b]) begin
        bank_lane_en[b] = wq_head_enable[b];
        bank_we[b] = 1'b1;
        bank_row[b] = row_of(wq_head_warp[b], wq_head_rd[b][REG_W-1:NB_W], wq_head_beat[b],
                             ctx.kparam.rows_per_warp);
      end else if (bank_read[b]) begin
        bank_beat[b] = req_beat[bank_holder[b]][bank_source[b]];
        bank_lane_en[b] = beat_mask_slice(hold_inst[bank_holder[b]].mask, bank_beat[b]);
        // Rows per warp are a multiple of BEATS, so a beat-0 row has its low
        // bits clear and an OR places the beat without an adder.
        bank_row[b] = hold_row[bank_holder[b]][bank_source[b]] | row_t'(bank_beat[b]);
      end else if (dbg_grant[b]) begin
        bank_lane_en[b] = lane_mask_t'(1) << dbg_lane_index;
        bank_row[b] = row_of(dbg_warp, dbg_reg[REG_W-1:NB_W], dbg_beat, ctx.kparam.rows_per_warp);
      end
    end
  end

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

  // Read return, one cycle after the grant
  logic [NB-1:0] ret_valid;
  logic [NB-1:0] ret_dbg;
  holder_t [NB-1:0] ret_holder;
  logic [NB-1:0][SOURCE_W-1:0] ret_source;
  beat_t [NB-1:0] ret_beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ret_valid <= '0;
      ret_dbg   <= '0;
    end else begin
      ret_valid <= bank_read;
      ret_dbg   <= dbg_grant;
    end
  end

  always_ff @(posedge clk) begin
    ret_holder <= bank_holder;
    ret_source <= bank_source;
    ret_beat   <= bank_beat;
  end

  // Dispatch in issue order per warp, oldest first per unit
  logic [HOLDERS-1:0] eligible;
  logic [UNITS-1:0] unit_valid;
  holder_t [UNITS-1:0] unit_holder;
  logic [UNITS-1:0] unit_ready;
  logic [UNITS-1:0] unit_fire;
  logic [UNITS-1:0] lock_valid;
  holder_t [UNITS-1:0] lock_holder;
  logic [HOLDERS-1:0] hold_release;
  logic [HOLDERS-1:0] hold_advance;

  assign unit_ready = {exec_lsu.ready, exec_div.ready, exec_fpu.ready, exec_alu.ready};

  always_comb begin
    for (int h = 0; h < HOLDERS; h++) begin
      eligible[h] = hold_valid[h] && !(|hold_pend[h]);
      for (int k = 0; k < HOLDERS; k++) begin
        if (k != h && hold_valid[k] && older[k][h] && hold_inst[k].warp == hold_inst[h].warp) begin
          eligible[h] = 1'b0;
        end
      end
    end

    unit_valid  = '0;
    unit_holder = '0;
    for (int u = 0; u < UNITS; u++) begin
      for (int h = 0; h < HOLDERS; h++) begin
        logic candidate;
        candidate = eligible[h] && int'(hold_inst[h].uop.unit) == u &&
                    (!lock_valid[u] || lock_holder[u] == holder_t'(h));
        for (int k = 0; k < HOLDERS; k++) begin
          if (k != h && eligible[k] && int'(hold_inst[k].uop.unit) == u && older[k][h] &&
              (!lock_valid[u] || lock_holder[u] == holder_t'(k))) begin
            candidate = 1'b0;
          end
        end
        if (candidate) begin
          unit_valid[u]  = 1'b1;
          unit_holder[u] = holder_t'(h);
        end
      end
    end
  end

  always_comb begin
    unit_fire = unit_valid & unit_ready;
    hold_release = '0;
    hold_advance = '0;
    for (int u = 0; u < UNITS; u++) begin
      if (unit_fire[u]) begin
        if (int'(hold_beat[unit_holder[u]]) == BEATS - 1) begin
          hold_release[unit_holder[u]] = 1'b1;
        end else begin
          hold_advance[unit_holder[u]] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid  <= '0;
      lock_holder <= '0;
    end else begin
      // A unit stays with its holder while a beat waits and between beats
      for (int u = 0; u < UNITS; u++) begin
        if (unit_valid[u]) begin
          lock_valid[u]  <= !unit_fire[u] || hold_advance[unit_holder[u]];
          lock_holder[u] <= unit_holder[u];
        end
      end
    end
  end

  // Unit operands. A collector dispatches in the cycle its last reads return,
  // so every source whose read returns in that cycle, from whichever bank,
  // takes the bank data around the collector register.
  lane_data_t [UNITS-1:0][SOURCES-1:0] unit_operand;

  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      for (int j = 0; j < SOURCES; j++) begin
        logic bypass;
        bypass = 1'b0;
        unit_operand[u][j] = '0;
        for (int b = 0; b < NB; b++) begin
          if (ret_valid[b] && ret_holder[b] == unit_holder[u] && ret_source[b] == SOURCE_W'(j) &&
              ret_beat[b] == hold_beat[unit_holder[u]]) begin
            bypass = 1'b1;
            unit_operand[u][j] = unit_operand[u][j] | bank_rdata[b];
          end
        end
        if (!bypass) begin
          unit_operand[u][j] = beat_data_slice(hold_data[unit_holder[u]][j],
                                               hold_beat[unit_holder[u]]);
        end
      end
    end
  end

  // Unit outputs
  assign exec_alu.valid = unit_valid[0];
  assign exec_alu.inst = hold_inst[unit_holder[0]];
  assign exec_alu.beat = hold_beat[unit_holder[0]];
  assign exec_alu.a = unit_operand[0][0];
  assign exec_alu.b = unit_operand[0][1];
  assign exec_alu.c = unit_operand[0][2];

  assign exec_fpu.valid = unit_valid[1];
  assign exec_fpu.inst = hold_inst[unit_holder[1]];
  assign exec_fpu.beat = hold_beat[unit_holder[1]];
  assign exec_fpu.a = unit_operand[1][0];
  assign exec_fpu.b = unit_operand[1][1];
  assign exec_fpu.c = unit_operand[1][2];

  assign exec_div.valid = unit_valid[2];
  assign exec_div.inst = hold_inst[unit_holder[2]];
  assign exec_div.beat = hold_beat[unit_holder[2]];
  assign exec_div.a = unit_operand[2][0];
  assign exec_div.b = unit_operand[2][1];
  assign exec_div.c = unit_operand[2][2];

  assign exec_lsu.valid = unit_valid[3];
  assign exec_lsu.inst = hold_inst[unit_holder[3]];
  assign exec_lsu.beat = hold_beat[unit_holder[3]];
  assign exec_lsu.a = unit_operand[3][0];
  assign exec_lsu.b = unit_operand[3][1];
  assign exec_lsu.c = unit_operand[3][2];

  // Acceptance from the R stage
  logic [COLLECTOR_CNT_W-1:0] free_count;
  holder_t [ISSUE_W-1:0] free_collector;
  logic [ISSUE_W-1:0] direct_avail;
  logic [ISSUE_W-1:0] accept;
  logic [ISSUE_W-1:0] accept_collector;
  holder_t [ISSUE_W-1:0] accept_holder;

  // A collector is free to R2 from the cycle after its release, so the free
  // count comes from flops and no unit ready reaches the issue path through it.
  always_comb begin
    free_count = '0;
    free_collector = '0;
    for (int c = 0; c < COLLECTORS; c++) begin
      if (!hold_valid[c]) begin
        for (int i = 0; i < ISSUE_W; i++) begin
          if (free_count == COLLECTOR_CNT_W'(i)) begin
            free_collector[i] = holder_t'(c);
          end
        end
        free_count = free_count + 1'b1;
      end
    end
  end

  // An instruction that needs no collector goes on when its dispatch register
  // is free, even with every collector busy.
  always_comb begin
    logic [COLLECTOR_CNT_W-1:0] taken;
    taken = '0;
    for (int i = 0; i < ISSUE_W; i++) begin
      direct_avail[i] = !hold_valid[COLLECTORS+i] || hold_release[COLLECTORS+i];
      if (accept_collector[i]) begin
        operand.ready[i] = free_count > taken;
        accept_holder[i] = free_collector[0];
        for (int k = 1; k < ISSUE_W; k++) begin
          if (taken == COLLECTOR_CNT_W'(k)) begin
            accept_holder[i] = free_collector[k];
          end
        end
      end else begin
        operand.ready[i] = direct_avail[i];
        accept_holder[i] = holder_t'(COLLECTORS + i);
      end
      accept[i] = operand.valid[i] && operand.ready[i];
      if (accept[i] && accept_collector[i]) begin
        taken = taken + 1'b1;
      end
    end
  end

  // Rows to read per source of an accepted instruction
  logic [ISSUE_W-1:0][SOURCES-1:0][BEATS-1:0] accept_pend;
  row_t [ISSUE_W-1:0][SOURCES-1:0] accept_row;
  bank_t [ISSUE_W-1:0][SOURCES-1:0] accept_bank;
  warp_data_t [ISSUE_W-1:0][SOURCES-1:0] accept_data;

  always_comb begin
    for (int i = 0; i < ISSUE_W; i++) begin
      logic older_collector;
      older_collector = 1'b0;
      for (int c = 0; c < COLLECTORS; c++) begin
        if (hold_valid[c] && hold_inst[c].warp == operand.inst[i].warp) begin
          older_collector = 1'b1;
        end
      end
      for (int j = 0; j < SOURCES; j++) begin
        reg_t register;
        register = in_src[i][j];
        accept_row[i][j] =
          row_of(operand.inst[i].warp, register[REG_W-1:NB_W], '0, ctx.kparam.rows_per_warp);
        accept_bank[i][j] = bank_of(operand.inst[i].warp[NB_W-1:0], register[NB_W-1:0]);
        accept_data[i][j] = (in_src_en[i][j] && operand.hit[i][j]) ? operand.data[i][j] : '0;
        for (int b = 0; b < BEATS; b++) begin
          accept_pend[i][j][b] = in_src_en[i][j] && !operand.hit[i][j] &&
                                 written[operand.inst[i].warp][register][b] &&
                                 (|beat_mask_slice(operand.inst[i].mask, beat_t'(b)));
        end
      end
      // A memory instruction takes a collector even when it reads nothing, so
      // that one the load-store unit refuses never holds the dispatch register
      // that all-hit work of every warp needs.
      accept_collector[i] = older_collector || (|accept_pend[i]) ||
                            operand.inst[i].uop.unit == UNIT_LSU;
    end
  end

  // Holder state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_valid <= '0;
      hold_pend  <= '0;
      hold_beat  <= '0;
    end else begin
      for (int h = 0; h < HOLDERS; h++) begin
        if (hold_release[h]) begin
          hold_valid[h] <= 1'b0;
          hold_beat[h]  <= '0;
        end else if (hold_advance[h]) begin
          hold_beat[h] <= hold_beat[h] + 1'b1;
        end
        for (int j = 0; j < SOURCES; j++) begin
          if (read_grant[h][j]) begin
            hold_pend[h][j][req_beat[h][j]] <= 1'b0;
          end
        end
      end
      for (int i = 0; i < ISSUE_W; i++) begin
        if (accept[i]) begin
          hold_valid[accept_holder[i]] <= 1'b1;
          hold_beat[accept_holder[i]]  <= '0;
          hold_pend[accept_holder[i]]  <= accept_pend[i];
        end
      end
    end
  end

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

  // Holder payload, clock-enabled so that free collectors do not toggle
  always_ff @(posedge clk) begin
    for (int i = 0; i < ISSUE_W; i++) begin
      if (accept[i]) begin
        hold_inst[accept_holder[i]] <= operand.inst[i];
        hold_row[accept_holder[i]]  <= accept_row[i];
        hold_bank[accept_holder[i]] <= accept_bank[i];
      end
    end
    for (int h = 0; h < HOLDERS; h++) begin
      for (int j = 0; j < SOURCES; j++) begin
        for (int i = 0; i < ISSUE_W; i++) begin
          if (accept[i] && accept_holder[i] == holder_t'(h)) begin
            hold_data[h][j] <= accept_data[i][j];
          end
        end
        for (int b = 0; b < NB; b++) begin
          if (ret_valid[b] && ret_holder[b] == holder_t'(h) && ret_source[b] == SOURCE_W'(j)) begin
            hold_data[h][j][int'(ret_beat[b])*LANES+:LANES] <= bank_rdata[b];
          end
        end
      end
    end
  end

  // Debug reads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_pend <= 1'b0;
      dbg.rd_valid <= 1'b0;
    end else begin
      dbg.rd_valid <= dbg_zero || (|dbg_grant);
      if (dbg_zero || (|dbg_grant)) begin
        dbg_pend <= 1'b0;
      end else if (dbg.rd_req && !dbg_pend) begin
        dbg_pend <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dbg.rd_req && !dbg_pend) begin
      dbg_warp <= dbg.sel_warp;
      dbg_reg  <= dbg.sel_reg;
      dbg_lane <= dbg.sel_lane;
    end
  end

  always_comb begin
    dbg.rd_data = '0;
    for (int b = 0; b < NB; b++) begin
      if (ret_dbg[b]) begin
        dbg.rd_data = bank_rdata[b][dbg_lane_index];
      end
    end
  end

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

  assign count.mrf_reads = 8'(event_count(EVENTS'(read_event_q)));
  assign count.mrf_writes = 8'(event_count(EVENTS'(write_event_q)));
  assign count.bank_conflicts = 8'(event_count(conflict_event_q));

endmodule
