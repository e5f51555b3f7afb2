// Global coalescer: one dmem request per 128-byte line, lowest pending lane first
module aby_lsu_coalesce
  import aby_pkg::*;
  import aby_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                        start_valid,
    input  dmem_kind_e                  start_kind,
    input  lsu_op_e                     start_op,
    input  warp_t                       start_warp,
    input  logic       [DMEM_TAG_W-1:0] start_tag,
    input  mask_t                       start_mask,
    input  warp_data_t                  start_addr,
    input  warp_data_t                  start_data,
    input  warp_data_t                  start_data2,
    output logic                        idle,
    output logic                        line_sent,
    output logic                        last_sent,

    output logic                                         req_valid,
    input  logic                                         req_ready,
    output dmem_kind_e                                   req_kind,
    output lsu_op_e                                      req_op,
    output warp_t                                        req_warp,
    output logic       [ DMEM_TAG_W-1:0]                 req_tag,
    output logic       [LINE_ADDR_W-1:0]                 req_line,
    output mask_t                                        req_mask,
    output logic       [    THREADS-1:0][LINE_OFF_W-1:0] req_offset,
    output warp_data_t                                   req_data,
    output warp_data_t                                   req_data2
);

  logic busy;
  mask_t pending;
  warp_data_t addr;
  mask_t lead;

  // Line of the lowest pending lane, an OR tree per address bit
  assign lead = first_thread(pending);

  always_comb begin
    for (int n = 0; n < LINE_ADDR_W; n++) begin
      mask_t bits;
      for (int i = 0; i < THREADS; i++) begin
        bits[i] = lead[i] && addr[i][LINE_OFF_W+n];
      end
      req_line[n] = |bits;
    end
  end

  always_comb begin
    for (int i = 0; i < THREADS; i++) begin
      req_mask[i]   = pending[i] && (addr[i][31:LINE_OFF_W] == req_line);
      req_offset[i] = addr[i][LINE_OFF_W-1:0];
    end
  end

  assign req_valid = busy;
  assign line_sent = req_valid && req_ready;
  assign last_sent = line_sent && ((pending & ~req_mask) == '0);
  assign idle = !busy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      pending <= '0;
    end else if (start_valid) begin
      busy <= (start_mask != '0) || (start_kind == DMEM_FENCE);
      pending <= start_mask;
    end else if (line_sent) begin
      pending <= pending & ~req_mask;
      busy <= !last_sent;
    end
  end

  // AMOCAS sends its compare value as data and its swap value as data2
  always_ff @(posedge clk) begin
    if (start_valid) begin
      req_kind <= start_kind;
      req_op <= start_op;
      req_warp <= start_warp;
      req_tag <= start_tag;
      addr <= start_addr;
      req_data <= (start_op == LSU_AMOCAS) ? start_data2 : start_data;
      req_data2 <= start_data;
    end
  end

endmodule
