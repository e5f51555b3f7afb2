// Request intake of the L1: a head register that the accept decision reads
// and a spare register behind it. dmem.req_ready is high while the spare is
// empty, so it comes from flops, and a stream of requests still enters one a
// cycle while the head is taken in every cycle. The intake also makes the
// L1's running flag.
module aby_l1d_intake
  import aby_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic running,

    // From the load-store unit
    input  logic                                         in_valid,
    output logic                                         in_ready,
    input  dmem_kind_e                                   in_kind,
    input  lsu_op_e                                      in_op,
    input  logic       [ DMEM_TAG_W-1:0]                 in_tag,
    input  logic       [LINE_ADDR_W-1:0]                 in_line,
    input  mask_t                                        in_mask,
    input  logic       [    THREADS-1:0][LINE_OFF_W-1:0] in_offset,
    input  warp_data_t                                   in_data,
    input  warp_data_t                                   in_data2,

    // Head request, taken by the accept decision
    output logic                                         req_valid,
    input  logic                                         req_taken,
    output dmem_kind_e                                   req_kind,
    output lsu_op_e                                      req_op,
    output logic       [ DMEM_TAG_W-1:0]                 req_tag,
    output logic       [LINE_ADDR_W-1:0]                 req_line,
    output mask_t                                        req_mask,
    output logic       [    THREADS-1:0][LINE_OFF_W-1:0] req_offset,
    output warp_data_t                                   req_data,
    output warp_data_t                                   req_data2,

    // A store or atomic is held here or enters in this cycle
    output logic holds_write
);

  typedef struct packed {
    dmem_kind_e                         kind;
    lsu_op_e                            op;
    logic [DMEM_TAG_W-1:0]              tag;
    logic [LINE_ADDR_W-1:0]             line;
    mask_t                              mask;
    logic [THREADS-1:0][LINE_OFF_W-1:0] offset;
    warp_data_t                         data;
    warp_data_t                         data2;
  } request_t;

  function automatic logic is_write(dmem_kind_e kind);
    return (kind == DMEM_STORE) || (kind == DMEM_ATOMIC);
  endfunction

  request_t incoming;
  request_t head;
  request_t spare;
  logic     head_valid;
  logic     spare_valid;
  logic     push;
  logic     head_free;

  assign incoming = '{
          kind: in_kind,
          op: in_op,
          tag: in_tag,
          line: in_line,
          mask: in_mask,
          offset: in_offset,
          data: in_data,
          data2: in_data2
      };

  // Ports take nothing while reset is asserted or in the cycle it is released
  logic running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  assign running = running_q && rst_n;
  assign in_ready = running && !spare_valid;
  assign push = in_valid && in_ready;
  assign head_free = !head_valid || req_taken;

  // Control
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
    end else begin
      if (head_free) begin
        head_valid  <= spare_valid || push;
        spare_valid <= 1'b0;
      end else if (push) begin
        spare_valid <= 1'b1;
      end
    end
  end

  // Storage. The spare is empty whenever a request is pushed.
  always_ff @(posedge clk) begin
    if (head_free) begin
      head <= spare_valid ? spare : incoming;
    end
    if (push && !head_free) begin
      spare <= incoming;
    end
  end

  assign req_valid = head_valid;
  assign req_kind = head.kind;
  assign req_op = head.op;
  assign req_tag = head.tag;
  assign req_line = head.line;
  assign req_mask = head.mask;
  assign req_offset = head.offset;
  assign req_data = head.data;
  assign req_data2 = head.data2;
  assign holds_write = (head_valid && is_write(
      head.kind
  )) || (spare_valid && is_write(
      spare.kind
  )) || (push && is_write(
      in_kind
  ));

endmodule
