// Global coalescer, stage L. The request register always holds a line of the
// global queue's head. While the L1 takes requests, the next line is the one
// of the lowest lane not yet sent, or the first line of the next entry, which
// Q worked out, so a request goes out in every cycle across instructions. The
// head's payload is copied into the request register with its first line, so
// every request output comes from a register.
module aby_lsu_coalesce
  import aby_pkg::*;
  import aby_lsu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic          head_valid,
    input  global_entry_t head,
    input  logic          second_valid,
    input  global_entry_t second,
    output logic          pop,

    output logic     line_sent,
    output lsu_tag_t sent_tag,
    output logic     sent_counts,
    output logic     sent_last,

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

  logic req_last;
  mask_t pending;
  logic advance;
  logic [LINE_ADDR_W-1:0] next_line;
  mask_t next_mask;
  logic source_valid;
  global_entry_t source;

  assign line_sent = req_valid && req_ready;
  assign advance = !req_valid || line_sent;
  assign pop = line_sent && req_last;

  // Next line of the head
  assign next_line = lead_line(pending, head.addr);
  assign next_mask = lanes_on_line(pending, head.addr, next_line);

  // Next entry: the one behind the head once the head's last line is taken
  assign source_valid = req_valid ? second_valid : head_valid;
  assign source = req_valid ? second : head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (advance) begin
      req_valid <= (req_valid && !req_last) || source_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (req_valid && !req_last) begin
        req_line <= next_line;
        req_mask <= next_mask;
        pending <= pending & ~next_mask;
        req_last <= (pending & ~next_mask) == '0;
      end else begin
        req_line <= source.first_line;
        req_mask <= source.first_mask;
        pending <= source.lanes & ~source.first_mask;
        req_last <= source.first_last;
        req_kind <= source.kind;
        req_op <= source.op;
        req_warp <= source.warp;
        req_tag <= DMEM_TAG_W'(source.tag);
        req_data <= source.data;
        req_data2 <= source.data2;
        for (int i = 0; i < THREADS; i++) begin
          req_offset[i] <= source.addr[i][LINE_OFF_W-1:0];
        end
      end
    end
  end

  assign sent_tag    = head.tag;
  assign sent_counts = (head.kind != DMEM_STORE);
  assign sent_last   = req_last;

endmodule
