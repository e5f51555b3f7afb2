// MRF write queue. Every main-file write is held here until its logical bank
// takes it, and each bank retires its own oldest entry, so up to MRF_BANKS
// writes leave in one cycle. A register always maps to one bank, so two
// writes of one register leave in the order they came. The queue also keeps
// the written bits, which turn the first write of a row into a full-row write.
// The two RFC ports push from registers on credit and deliver their data one
// cycle after the push.
module aby_mrf_wq
  import aby_pkg::*;
#(
  parameter int unsigned DEPTH = MRF_WQ_DEPTH
) (
  input logic clk,
  input logic rst_n,

  aby_launch_if.sink launch,
  aby_mrfwr_if.dst   wr_rfc0,
  aby_mrfwr_if.dst   wr_rfc1,
  aby_mrfwr_if.dst   wr_lsu,
  aby_mrfwr_if.dst   wr_ctrl,

  output logic       [MRF_BANKS-1:0] head_valid,
  output warp_t      [MRF_BANKS-1:0] head_warp,
  output reg_t       [MRF_BANKS-1:0] head_rd,
  output beat_t      [MRF_BANKS-1:0] head_beat,
  output lane_mask_t [MRF_BANKS-1:0] head_enable,
  output lane_data_t [MRF_BANKS-1:0] head_data,
  input  logic       [MRF_BANKS-1:0] head_pop,

  output logic  [      DEPTH-1:0]                                  entry_valid,
  output warp_t [      DEPTH-1:0]                                  entry_warp,
  output reg_t  [      DEPTH-1:0]                                  entry_rd,
  output logic  [$clog2(DEPTH):0]                                  count,
  output logic  [      WARPS-1:0]                                  busy,
  output logic  [      WARPS-1:0][MRF_WRITTEN_REGS-1:0][BEATS-1:0] written
);

  localparam int unsigned PORTS = 4;
  localparam int unsigned NB = MRF_BANKS;
  localparam int unsigned NB_W = $clog2(NB);
  localparam int unsigned SLOT_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = SLOT_W + 1;
  localparam int unsigned POP_W = $clog2(NB + 1);
  localparam int unsigned CTRL_PORT = 3;
  localparam int unsigned LATE_PORTS = 2;
  localparam int unsigned CREDIT_PORTS = 2;

  typedef logic [NB_W-1:0] bank_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // Port gather
  logic [PORTS-1:0] port_valid;
  logic [PORTS-1:0] port_ready;
  warp_t [PORTS-1:0] port_warp;
  reg_t [PORTS-1:0] port_rd;
  beat_t [PORTS-1:0] port_beat;
  lane_mask_t [PORTS-1:0] port_mask;
  lane_data_t [PORTS-1:0] port_data;
  bank_t [PORTS-1:0] port_bank;

  assign port_valid = {wr_ctrl.valid, wr_lsu.valid, wr_rfc1.valid, wr_rfc0.valid};
  assign port_warp = {wr_ctrl.warp, wr_lsu.warp, wr_rfc1.warp, wr_rfc0.warp};
  assign port_rd = {wr_ctrl.rd, wr_lsu.rd, wr_rfc1.rd, wr_rfc0.rd};
  assign port_beat = {wr_ctrl.beat, wr_lsu.beat, wr_rfc1.beat, wr_rfc0.beat};
  assign port_mask = {wr_ctrl.mask, wr_lsu.mask, wr_rfc1.mask, wr_rfc0.mask};
  assign port_data = {wr_ctrl.data, wr_lsu.data, wr_rfc1.data, wr_rfc0.data};

  always_comb begin
    for (int k = 0; k < PORTS; k++) begin
      port_bank[k] = port_warp[k][NB_W-1:0] + port_rd[k][NB_W-1:0];
    end
  end

  // The RFC ports push from the RFC's output registers, a cycle after their
  // grant, so their readies are registered credits: ready in one cycle means
  // a push in the next one always finds room. A credit is given only when the
  // entries left after this cycle, less the credits already given, cover it.
  // The load-store and control ports are ready when an entry is free for them
  // beyond the credits given and the credit pushes of the cycle, and the
  // control port also leaves one for the load-store port. The credit pushes
  // come straight from the RFC's registers, so these readies stay shallow.
  logic [CREDIT_PORTS-1:0] credit;
  logic [CREDIT_PORTS-1:0] credit_used;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic [COUNT_W:0] credit_room;

  function automatic logic [COUNT_W:0] credit_count(logic [CREDIT_PORTS-1:0] bits);
    return (COUNT_W + 1)'($countones(bits));
  endfunction

  always_comb begin
    for (int k = 0; k < PORTS; k++) begin
      if (k < CREDIT_PORTS) begin
        port_ready[k] = credit[k];
      end else begin
        port_ready[k] = {1'b0, count_q} + credit_count(credit) +
                        credit_count(port_valid[CREDIT_PORTS-1:0]) +
                        (COUNT_W + 1)'(k - CREDIT_PORTS + 1) <= (COUNT_W + 1)'(DEPTH);
      end
    end
  end

  assign wr_rfc0.ready = port_ready[0];
  assign wr_rfc1.ready = port_ready[1];
  assign wr_lsu.ready  = port_ready[2];
  assign wr_ctrl.ready = port_ready[3];

  // Entry state
  logic [DEPTH-1:0] entry_valid_q;
  logic [DEPTH-1:0] entry_late_q;
  warp_t [DEPTH-1:0] entry_warp_q;
  reg_t [DEPTH-1:0] entry_rd_q;
  beat_t [DEPTH-1:0] entry_beat_q;
  bank_t [DEPTH-1:0] entry_bank_q;
  lane_mask_t [DEPTH-1:0] entry_enable_q;
  lane_data_t [DEPTH-1:0] entry_data_q;
  logic [DEPTH-1:0][DEPTH-1:0] older_q;
  logic [WARPS-1:0][MRF_WRITTEN_REGS-1:0][BEATS-1:0] written_q;
  logic [LATE_PORTS-1:0] late_due;
  slot_t [LATE_PORTS-1:0] late_slot;
  lane_mask_t [LATE_PORTS-1:0] late_mask;
  lane_data_t [PORTS-1:0] port_masked;
  lane_data_t [DEPTH-1:0] arriving;

  // Free entries, lowest index first, one for each pushing port
  slot_t [PORTS-1:0] free_slot;

  always_comb begin
    logic [COUNT_W-1:0] found;
    found = '0;
    free_slot = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (!entry_valid_q[e]) begin
        for (int n = 0; n < PORTS; n++) begin
          if (found == COUNT_W'(n)) begin
            free_slot[n] = slot_t'(e);
          end
        end
        found = found + 1'b1;
      end
    end
  end

  // Entry and first write of a row per port
  logic  [  PORTS-1:0] port_push;
  logic  [  PORTS-1:0] port_first;
  slot_t [  PORTS-1:0] port_slot;
  logic  [COUNT_W-1:0] push_count;

  always_comb begin
    push_count = '0;
    for (int k = 0; k < PORTS; k++) begin
      port_push[k] = port_valid[k] && (k < CREDIT_PORTS || port_ready[k]);
      port_slot[k] = free_slot[0];
      for (int n = 1; n < PORTS; n++) begin
        if (push_count == COUNT_W'(n)) begin
          port_slot[k] = free_slot[n];
        end
      end
      port_first[k] = !written_q[port_warp[k]][port_rd[k]][port_beat[k]];
      for (int j = 0; j < k; j++) begin
        if (port_push[j] && port_warp[j] == port_warp[k] && port_rd[j] == port_rd[k] &&
            port_beat[j] == port_beat[k]) begin
          port_first[k] = 1'b0;
        end
      end
      // The control unit initializes the hidden register before launch, so
      // its write always fills the whole row.
      if (k == CTRL_PORT) begin
        port_first[k] = 1'b1;
      end
      if (port_push[k]) begin
        push_count = push_count + 1'b1;
      end
    end
  end

  // Oldest entry of each bank
  logic [NB-1:0][DEPTH-1:0] head_onehot;
  logic [DEPTH-1:0] pop_entry;
  logic [POP_W-1:0] pop_count;

  always_comb begin
    for (int b = 0; b < NB; b++) begin
      for (int e = 0; e < DEPTH; e++) begin
        head_onehot[b][e] = entry_valid_q[e] && entry_bank_q[e] == bank_t'(b);
        for (int i = 0; i < DEPTH; i++) begin
          if (entry_valid_q[i] && entry_bank_q[i] == bank_t'(b) && older_q[i][e]) begin
            head_onehot[b][e] = 1'b0;
          end
        end
      end
    end

    pop_entry = '0;
    pop_count = '0;
    for (int b = 0; b < NB; b++) begin
      if (head_pop[b]) begin
        pop_entry = pop_entry | head_onehot[b];
        pop_count = pop_count + 1'b1;
      end
    end
  end

  // An RFC push's data arrives in the cycle after the push, and a bank whose
  // oldest entry is that push writes the data straight from the port. The
  // entry then holds a place for two cycles, as a push with its data does.
  always_comb begin
    head_valid  = '0;
    head_warp   = '0;
    head_rd     = '0;
    head_beat   = '0;
    head_enable = '0;
    head_data   = '0;
    for (int b = 0; b < NB; b++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (head_onehot[b][e]) begin
          head_valid[b]  = 1'b1;
          head_warp[b]   = head_warp[b] | entry_warp_q[e];
          head_rd[b]     = head_rd[b] | entry_rd_q[e];
          head_beat[b]   = head_beat[b] | entry_beat_q[e];
          head_enable[b] = head_enable[b] | entry_enable_q[e];
          head_data[b]   = head_data[b] | (entry_late_q[e] ? arriving[e] : entry_data_q[e]);
        end
      end
    end
  end

  // Control state
  always_comb begin
    count_next  = count_q + push_count - COUNT_W'(pop_count);
    credit_room = (COUNT_W + 1)'(DEPTH) - {1'b0, count_next} - credit_count(credit);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
      entry_valid_q <= '0;
      credit <= '0;
      credit_used <= '0;
    end else begin
      entry_valid_q <= entry_valid_q & ~pop_entry;
      for (int k = 0; k < PORTS; k++) begin
        if (port_push[k]) begin
          entry_valid_q[port_slot[k]] <= 1'b1;
        end
      end
      count_q <= count_next;
      credit_used <= credit;
      for (int k = 0; k < CREDIT_PORTS; k++) begin
        credit[k] <= !credit_room[COUNT_W] && credit_room >= (COUNT_W + 1)'(k + 1);
      end
    end
  end

  // Age order. A new entry is younger than every entry already held and than
  // the entries of lower ports pushed with it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int k = 0; k < PORTS; k++) begin
        if (port_push[k]) begin
          for (int i = 0; i < DEPTH; i++) begin
            older_q[i][port_slot[k]] <= entry_valid_q[i];
            older_q[port_slot[k]][i] <= 1'b0;
          end
          for (int j = 0; j < k; j++) begin
            if (port_push[j]) begin
              older_q[port_slot[j]][port_slot[k]] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Late data of the RFC ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_due <= '0;
      entry_late_q <= '0;
    end else begin
      for (int k = 0; k < LATE_PORTS; k++) begin
        late_due[k] <= port_push[k];
      end
      entry_late_q <= '0;
      for (int k = 0; k < LATE_PORTS; k++) begin
        if (port_push[k]) begin
          entry_late_q[port_slot[k]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < LATE_PORTS; k++) begin
      if (port_push[k]) begin
        late_slot[k] <= port_slot[k];
        late_mask[k] <= port_mask[k];
      end
    end
  end

  // Entry payload, with masked-off lanes zeroed for a first write
  always_comb begin
    for (int k = 0; k < PORTS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        if (k < LATE_PORTS) begin
          port_masked[k][l] = port_data[k][l] & {32{late_mask[k][l]}};
        end else begin
          port_masked[k][l] = port_data[k][l] & {32{port_mask[k][l]}};
        end
      end
    end
  end

  // Data arriving for each entry in this cycle
  always_comb begin
    arriving = '0;
    for (int k = 0; k < LATE_PORTS; k++) begin
      if (late_due[k]) begin
        arriving[late_slot[k]] = port_masked[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < PORTS; k++) begin
      if (port_push[k]) begin
        entry_warp_q[port_slot[k]] <= port_warp[k];
        entry_rd_q[port_slot[k]] <= port_rd[k];
        entry_beat_q[port_slot[k]] <= port_beat[k];
        entry_bank_q[port_slot[k]] <= port_bank[k];
        entry_enable_q[port_slot[k]] <= port_mask[k] | {LANES{port_first[k]}};
      end
    end
    for (int k = 0; k < LATE_PORTS; k++) begin
      if (late_due[k]) begin
        entry_data_q[late_slot[k]] <= port_masked[k];
      end
    end
    for (int k = LATE_PORTS; k < PORTS; k++) begin
      if (port_push[k]) begin
        entry_data_q[port_slot[k]] <= port_masked[k];
      end
    end
  end

  // Written bits, cleared at launch except for the hidden register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      if (launch.valid) begin
        for (int r = 0; r < MRF_WRITTEN_REGS; r++) begin
          if (r != HIDDEN_REG) begin
            written_q[launch.warp][r] <= '0;
          end
        end
      end
      for (int k = 0; k < PORTS; k++) begin
        if (port_push[k]) begin
          written_q[port_warp[k]][port_rd[k]][port_beat[k]] <= 1'b1;
        end
      end
    end
  end

  // Search view. A credit push is in the RFC's output register until this
  // cycle, so reads see it here already, at the entry it takes, as they
  // would have seen it queued if it had been pushed at its grant.
  logic [DEPTH-1:0] landing;

  always_comb begin
    landing = '0;
    for (int e = 0; e < DEPTH; e++) begin
      entry_warp[e] = entry_warp_q[e];
      entry_rd[e] = entry_rd_q[e];
    end
    for (int k = 0; k < CREDIT_PORTS; k++) begin
      if (port_push[k]) begin
        landing[port_slot[k]] = 1'b1;
        entry_warp[port_slot[k]] = port_warp[k];
        entry_rd[port_slot[k]] = port_rd[k];
      end
    end
    entry_valid = entry_valid_q | landing;
  end

  assign count = count_q + COUNT_W'($countones(port_push[CREDIT_PORTS-1:0]));

  always_comb begin
    busy = '0;
    for (int w = 0; w < WARPS; w++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (entry_valid[e] && entry_warp[e] == warp_t'(w)) begin
          busy[w] = 1'b1;
        end
      end
    end
  end

  // Written bits with the credit pushes of this cycle, so that a read taken
  // now never mistakes a register on its way in for an unwritten one
  always_comb begin
    written = written_q;
    for (int k = 0; k < CREDIT_PORTS; k++) begin
      if (port_push[k]) begin
        written[port_warp[k]][port_rd[k]][port_beat[k]] = 1'b1;
      end
    end
  end

endmodule
