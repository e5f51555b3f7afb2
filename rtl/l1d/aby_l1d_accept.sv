// Accept decision of the L1 for the request at the head of the intake
module aby_l1d_accept
  import aby_pkg::*;
#(
    parameter  int unsigned SEGMENTS = 1,
    localparam int unsigned SEG_W    = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // Head request and what the tags, MSHRs and write path say about it
    input logic       req_valid,
    input dmem_kind_e req_kind,
    input logic       req_hit,
    input logic       req_merge,
    input logic       req_completing,
    input logic       req_line_owned,
    input logic       req_write_pending,
    input logic       req_word_store,
    input logic       free_found,
    input logic       victim_found,
    input logic       hit_full,
    input logic       hit_set_pending,
    input logic       wq_full,
    input logic       wq_pending,
    input logic       atomic_slot_free,
    input logic       atomic_busy,
    input logic       fence_resp_pending,
    input logic       array_store_free,
    input logic       store_hit_write_now,
    input logic       ifill_req_valid,

    output logic             accept,
    output logic             accept_load_hit,
    output logic             accept_merge,
    output logic             accept_alloc,
    output logic             accept_store,
    output logic             accept_atomic,
    output logic             accept_fence,
    output logic             store_hit_write,
    output logic [SEG_W-1:0] store_seg,
    output logic             ifill_accept
);

  logic req_can_go;
  logic store_last_seg;

  // An instruction fill takes a free MSHR ahead of a load miss or an atomic,
  // so that ifill.req_ready does not wait on the accept decision
  assign ifill_accept   = running && ifill_req_valid && free_found;

  assign store_last_seg = (SEGMENTS == 1) || (store_seg == SEG_W'(SEGMENTS - 1));

  always_comb begin
    req_can_go = 1'b0;
    store_hit_write = 1'b0;
    if (running && req_valid) begin
      unique case (req_kind)
        DMEM_LOAD: begin
          if (req_hit) begin
            req_can_go = !hit_full;
          end else if (req_merge) begin
            req_can_go = 1'b1;
          end else begin
            req_can_go = !req_completing && !req_line_owned && !req_write_pending && free_found
                && !ifill_accept && victim_found && !hit_set_pending;
          end
        end
        DMEM_STORE: begin
          store_hit_write = req_hit && req_word_store;
          req_can_go = !wq_full && !req_completing && !(req_hit && hit_set_pending)
              && (!store_hit_write || (store_last_seg && array_store_free));
        end
        DMEM_ATOMIC: begin
          req_can_go = atomic_slot_free && free_found && !ifill_accept && !req_write_pending;
        end
        default: begin
          req_can_go = !wq_pending && !atomic_busy && !fence_resp_pending;
        end
      endcase
    end
  end

  assign accept = req_can_go;
  assign accept_load_hit = accept && (req_kind == DMEM_LOAD) && req_hit;
  assign accept_merge = accept && (req_kind == DMEM_LOAD) && !req_hit && req_merge;
  assign accept_alloc = accept && (req_kind == DMEM_LOAD) && !req_hit && !req_merge;
  assign accept_store = accept && (req_kind == DMEM_STORE);
  assign accept_atomic = accept && (req_kind == DMEM_ATOMIC);
  assign accept_fence = accept && (req_kind == DMEM_FENCE);

  // Multi-segment store hits hold the request one cycle per segment
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      store_seg <= '0;
    end else if (store_hit_write_now && !store_last_seg) begin
      store_seg <= store_seg + 1'b1;
    end else if (accept) begin
      store_seg <= '0;
    end
  end

endmodule
