// Request assertions of aby_lsu_coalesce, bound into it
module aby_lsu_coalesce_checker
  import aby_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         head_valid,
    input mask_t                        head_lanes,
    input dmem_kind_e                   head_kind,
    input logic       [ DMEM_TAG_W-1:0] head_tag,
    input logic                         req_valid,
    input logic                         req_ready,
    input dmem_kind_e                   req_kind,
    input logic       [ DMEM_TAG_W-1:0] req_tag,
    input logic       [LINE_ADDR_W-1:0] req_line,
    input mask_t                        req_mask,
    input mask_t                        pending,
    input logic                         req_last
);

  // Request payload held while the L1 is not ready
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(
      req_line
  ) && $stable(
      req_mask
  ) && $stable(
      req_tag
  ) && $stable(
      req_kind
  ))
  else $error("dmem request changed before ready");

  // A request is always a line of the queue's head, and only a fence goes out without threads
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> head_valid && (req_mask & ~head_lanes) == '0)
  else $error("dmem request of no queued instruction");

  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_mask != '0 || req_kind == DMEM_FENCE)
  else $error("empty dmem request");

  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (req_mask & pending) == '0 && (req_last == (pending == '0)))
  else $error("request lanes sent twice, or last flag wrong");

  // The payload copied with the first line stays that of the head
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> req_kind == head_kind && req_tag == head_tag)
  else $error("request payload is not the head's");

  // The request flop clears at the first reset edge, so only a transfer is ruled out
  assert property (@(posedge clk) !rst_n |-> !(req_valid && req_ready))
  else $error("dmem request taken in reset");

  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> !req_valid)
  else $error("dmem request held in reset");

endmodule

bind aby_lsu_coalesce aby_lsu_coalesce_checker u_checker (
    .clk       (clk),
    .rst_n     (rst_n),
    .head_valid(head_valid),
    .head_lanes(head.lanes),
    .head_kind (head.kind),
    .head_tag  (DMEM_TAG_W'(head.tag)),
    .req_valid (req_valid),
    .req_ready (req_ready),
    .req_kind  (req_kind),
    .req_tag   (req_tag),
    .req_line  (req_line),
    .req_mask  (req_mask),
    .pending   (pending),
    .req_last  (req_last)
);
