// MRF write queue: every main-file write passes through here in accept order.
// It also keeps the written bits, so the first write of a register row can be
// turned into a full-row write with zeros in the lanes it masks off.
module aby_mrf_wq
  import aby_pkg::*;
#(
  parameter int unsigned DEPTH = 8
) (
  input logic clk,
  input logic rst_n,

  aby_launch_if.sink launch,
  aby_mrfwr_if.dst   wr_rfc0,
  aby_mrfwr_if.dst   wr_rfc1,
  aby_mrfwr_if.dst   wr_lsu,
  aby_mrfwr_if.dst   wr_ctrl,

  output logic       head_valid,
  output warp_t      head_warp,
  output reg_t       head_rd,
  output beat_t      head_beat,
  output lane_mask_t head_enable,
  output lane_data_t head_data,
  input  logic       head_pop,

  output logic  [      DEPTH-1:0]                      entry_valid,
  output warp_t [      DEPTH-1:0]                      entry_warp,
  output reg_t  [      DEPTH-1:0]                      entry_rd,
  output logic  [$clog2(DEPTH):0]                      count,
  output logic  [      WARPS-1:0]                      busy,
  output logic  [      WARPS-1:0][REGS-1:0][BEATS-1:0] written
);

  localparam int unsigned PORTS = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned CTRL_PORT = 3;

  // Port gather
  logic [PORTS-1:0] port_valid;
  logic [PORTS-1:0] port_ready;
  warp_t [PORTS-1:0] port_warp;
  reg_t [PORTS-1:0] port_rd;
  beat_t [PORTS-1:0] port_beat;
  lane_mask_t [PORTS-1:0] port_mask;
  lane_data_t [PORTS-1:0] port_data;

  assign port_valid = {wr_ctrl.valid, wr_lsu.valid, wr_rfc1.valid, wr_rfc0.valid};
  assign port_warp = {wr_ctrl.warp, wr_lsu.warp, wr_rfc1.warp, wr_rfc0.warp};
  assign port_rd = {wr_ctrl.rd, wr_lsu.rd, wr_rfc1.rd, wr_rfc0.rd};
  assign port_beat = {wr_ctrl.beat, wr_lsu.beat, wr_rfc1.beat, wr_rfc0.beat};
  assign port_mask = {wr_ctrl.mask, wr_lsu.mask, wr_rfc1.mask, wr_rfc0.mask};
  assign port_data = {wr_ctrl.data, wr_lsu.data, wr_rfc1.data, wr_rfc0.data};

  // Port k is ready when k + 1 entries are free, so ready never depends on
  // the valid of another port.
  always_comb begin
    for (int k = 0; k < PORTS; k++) begin
      port_ready[k] = (count <= COUNT_W'(DEPTH - k - 1));
    end
  end

  assign wr_rfc0.ready = port_ready[0];
  assign wr_rfc1.ready = port_ready[1];
  assign wr_lsu.ready  = port_ready[2];
  assign wr_ctrl.ready = port_ready[3];

  // Queue storage
  logic [PTR_W-1:0] head_ptr;
  logic [PTR_W-1:0] tail_ptr;
  warp_t [DEPTH-1:0] entry_warp_q;
  reg_t [DEPTH-1:0] entry_rd_q;
  beat_t [DEPTH-1:0] entry_beat_q;
  lane_mask_t [DEPTH-1:0] entry_enable_q;
  lane_data_t [DEPTH-1:0] entry_data_q;
  logic [DEPTH-1:0] entry_valid_q;

  logic [PORTS-1:0] port_push;
  logic [PORTS-1:0] port_first;
  logic [PORTS-1:0][PTR_W-1:0] port_slot;
  logic [COUNT_W-1:0] push_count;

  // First write of a row and queue position per port
  always_comb begin
    push_count = '0;
    for (int k = 0; k < PORTS; k++) begin
      port_push[k]  = port_valid[k] && port_ready[k];
      port_slot[k]  = tail_ptr + PTR_W'(push_count);
      port_first[k] = !written[port_warp[k]][port_rd[k]][port_beat[k]];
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

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ptr <= '0;
      tail_ptr <= '0;
      count <= '0;
      entry_valid_q <= '0;
    end else begin
      if (head_pop) begin
        entry_valid_q[head_ptr] <= 1'b0;
        head_ptr <= head_ptr + 1'b1;
      end
      for (int k = 0; k < PORTS; k++) begin
        if (port_push[k]) begin
          entry_valid_q[port_slot[k]] <= 1'b1;
        end
      end
      tail_ptr <= tail_ptr + PTR_W'(push_count);
      count <= count + push_count - COUNT_W'(head_pop);
    end
  end

  // Entry payload, with masked-off lanes zeroed for a first write
  lane_data_t [PORTS-1:0] port_masked;

  always_comb begin
    for (int k = 0; k < PORTS; k++) begin
      for (int l = 0; l < LANES; l++) begin
        port_masked[k][l] = port_data[k][l] & {32{port_mask[k][l]}};
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < PORTS; k++) begin
      if (port_push[k]) begin
        entry_warp_q[port_slot[k]] <= port_warp[k];
        entry_rd_q[port_slot[k]] <= port_rd[k];
        entry_beat_q[port_slot[k]] <= port_beat[k];
        entry_enable_q[port_slot[k]] <= port_mask[k] | {LANES{port_first[k]}};
        entry_data_q[port_slot[k]] <= port_masked[k];
      end
    end
  end

  // Written bits, cleared at launch except for the hidden register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written <= '0;
    end else begin
      if (launch.valid) begin
        for (int r = 0; r < REGS; r++) begin
          if (r != HIDDEN_REG) begin
            written[launch.warp][r] <= '0;
          end
        end
      end
      for (int k = 0; k < PORTS; k++) begin
        if (port_push[k]) begin
          written[port_warp[k]][port_rd[k]][port_beat[k]] <= 1'b1;
        end
      end
    end
  end

  // Head and search view
  assign head_valid = entry_valid_q[head_ptr];
  assign head_warp = entry_warp_q[head_ptr];
  assign head_rd = entry_rd_q[head_ptr];
  assign head_beat = entry_beat_q[head_ptr];
  assign head_enable = entry_enable_q[head_ptr];
  assign head_data = entry_data_q[head_ptr];

  assign entry_valid = entry_valid_q;
  assign entry_warp = entry_warp_q;
  assign entry_rd = entry_rd_q;

  always_comb begin
    busy = '0;
    for (int w = 0; w < WARPS; w++) begin
      for (int e = 0; e < DEPTH; e++) begin
        if (entry_valid_q[e] && entry_warp_q[e] == warp_t'(w)) begin
          busy[w] = 1'b1;
        end
      end
    end
  end

endmodule
