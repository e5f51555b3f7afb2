// Illegal-instruction fault of the scheduler. The lowest warp whose head is
// illegal is reported with the head's PC and the warp's lowest active lane.
module aby_sched_fault
  import aby_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic            [WARPS-1:0] illegal_head,
    input  uop_t            [WARPS-1:0] head,
    input  mask_t           [WARPS-1:0] active_mask,
    output logic                        illegal_valid,
    output warp_t                       illegal_warp,
           aby_fault_if.src             fault
);

  assign illegal_valid = illegal_head != '0;
  assign illegal_warp  = warp_onehot_index(warp_lowest(illegal_head));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault.valid <= 1'b0;
    end else begin
      fault.valid <= illegal_valid;
    end
  end

  function automatic logic [4:0] lowest_lane(mask_t mask);
    logic [4:0] lane;
    lane = '0;
    for (int i = THREADS - 1; i >= 0; i--) begin
      if (mask[i]) begin
        lane = 5'(i);
      end
    end
    return lane;
  endfunction

  always_ff @(posedge clk) begin
    if (illegal_valid) begin
      fault.pc   <= head[illegal_warp].pc;
      fault.lane <= lowest_lane(active_mask[illegal_warp]);
      fault.warp <= illegal_warp;
    end
  end

  assign fault.cause = FAULT_ILLEGAL;
  assign fault.warp_valid = 1'b1;

endmodule
