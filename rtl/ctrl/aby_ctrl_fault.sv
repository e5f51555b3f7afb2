// First fault since the last clear, and a count of the rest
module aby_ctrl_fault
  import aby_pkg::*;
#(
  parameter int unsigned KERNEL_ID_W   = 4,
  parameter int unsigned FAULT_SOURCES = 4
) (
  input logic clk,
  input logic rst_n,

  input logic   [FAULT_SOURCES-1:0]       fault_valid,
  input fault_e [FAULT_SOURCES-1:0]       fault_cause,
  input logic   [FAULT_SOURCES-1:0][31:0] fault_pc,
  input logic   [FAULT_SOURCES-1:0][ 4:0] fault_lane,
  input logic   [FAULT_SOURCES-1:0]       fault_warp_valid,
  input warp_t  [FAULT_SOURCES-1:0]       fault_warp,
  input cta_t   [        WARPS-1:0]       warp_cta,
  input logic   [  KERNEL_ID_W-1:0]       running_id,
  input logic                             clear,

  output fault_e                   cause,
  output logic   [           31:0] pc,
  output logic   [            4:0] lane,
  output logic                     warp_valid,
  output warp_t                    warp,
  output cta_t                     cta,
  output logic   [KERNEL_ID_W-1:0] kernel,
  output logic   [           31:0] count
);

  localparam int unsigned SOURCE_W = $clog2(FAULT_SOURCES);
  localparam int unsigned NUMBER_W = $clog2(FAULT_SOURCES + 1);

  logic                fault_any;
  logic [SOURCE_W-1:0] first;
  logic [NUMBER_W-1:0] number;
  logic                record_empty;
  logic [32:0]         count_sum;

  assign fault_any = |fault_valid;
  assign record_empty = (cause == FAULT_NONE) || clear;

  // Lowest source wins the record
  always_comb begin
    first = '0;
    number = '0;
    for (int i = FAULT_SOURCES - 1; i >= 0; i--) begin
      if (fault_valid[i]) begin
        first = SOURCE_W'(i);
      end
    end
    for (int i = 0; i < FAULT_SOURCES; i++) begin
      number = number + NUMBER_W'(fault_valid[i]);
    end
  end

  always_comb begin
    count_sum = 33'(clear ? 32'd0 : count) + 33'(number);
    if (fault_any && record_empty) begin
      count_sum = count_sum - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cause <= FAULT_NONE;
      count <= '0;
      pc <= '0;
      lane <= '0;
      warp <= '0;
      cta <= '0;
      kernel <= '0;
      warp_valid <= 1'b0;
    end else begin
      if (clear) begin
        cause <= FAULT_NONE;
        pc <= '0;
        lane <= '0;
        warp <= '0;
        cta <= '0;
        kernel <= '0;
        warp_valid <= 1'b0;
      end
      if (fault_any && record_empty) begin
        cause <= fault_cause[first];
        pc <= fault_pc[first];
        lane <= fault_lane[first];
        warp_valid <= fault_warp_valid[first];
        warp <= fault_warp_valid[first] ? fault_warp[first] : '0;
        cta <= fault_warp_valid[first] ? warp_cta[fault_warp[first]] : '0;
        kernel <= running_id;
      end
      count <= count_sum[32] ? '1 : count_sum[31:0];
    end
  end

endmodule
