// L1 reports to other units, each driven from a register
module aby_l1d_report
  import aby_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Accepted request
    input logic                        accept,
    input dmem_kind_e                  req_kind,
    input logic                        req_hit,
    input logic       [DMEM_TAG_W-1:0] req_tag,
    input logic                        accept_store,
    input logic                        accept_atomic,

    // Instruction fill beat on the R channel
    input logic                  fill_beat,
    input logic [           1:0] fill_index,
    input logic [AXI_DATA_W-1:0] fill_data,
    input logic                  fill_last,
    input logic                  fill_error,

    // Write path state
    input logic store_error,
    input logic wq_pending,
    input logic atomic_busy,
    input logic intake_writes,

    output logic                  miss_valid,
    output logic [DMEM_TAG_W-1:0] miss_tag,
    output logic [           2:0] l1_hits,
    output logic [           2:0] l1_misses,
    output logic                  ifill_valid,
    output logic [           1:0] ifill_beat,
    output logic [AXI_DATA_W-1:0] ifill_data,
    output logic                  ifill_last,
    output logic                  ifill_err,
    output logic                  fault_valid,
    output logic                  writes_pending
);

  logic load_or_store;

  assign load_or_store = (req_kind == DMEM_LOAD) || (req_kind == DMEM_STORE);

  // Instruction fill errors. The icache has one fill in flight, so one flag
  // collects the error over its beats. A fill error that ends in the cycle of a
  // store error waits one cycle, so that each is recorded and counted.
  logic ifill_error_seen;
  logic ifill_fault_due;
  logic ifill_fault_pending;

  assign ifill_fault_due = (fill_beat && fill_last && (fill_error || ifill_error_seen))
                        || ifill_fault_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ifill_error_seen <= 1'b0;
      ifill_fault_pending <= 1'b0;
    end else begin
      if (fill_beat) begin
        ifill_error_seen <= !fill_last && (ifill_error_seen || fill_error);
      end
      ifill_fault_pending <= ifill_fault_due && store_error;
    end
  end

  // Every report trails its event by one cycle. A store or atomic counts as a
  // pending write from the cycle after it enters the intake, before the write
  // queue or the atomic slot shows it, so control never sees the L1 drained
  // early.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_valid <= 1'b0;
      l1_hits <= '0;
      l1_misses <= '0;
      ifill_valid <= 1'b0;
      fault_valid <= 1'b0;
      writes_pending <= 1'b0;
    end else begin
      miss_valid <= accept && (((req_kind == DMEM_LOAD) && !req_hit) || (req_kind == DMEM_ATOMIC));
      l1_hits <= 3'(accept && req_hit && load_or_store);
      l1_misses <= 3'(accept && ((req_kind == DMEM_ATOMIC) || (!req_hit && load_or_store)));
      ifill_valid <= fill_beat;
      fault_valid <= store_error || ifill_fault_due;
      writes_pending <= wq_pending || atomic_busy || intake_writes || accept_store || accept_atomic;
    end
  end

  always_ff @(posedge clk) begin
    miss_tag <= req_tag;
    if (fill_beat) begin
      ifill_beat <= fill_index;
      ifill_data <= fill_data;
      ifill_last <= fill_last;
      ifill_err  <= fill_error;
    end
  end

endmodule
