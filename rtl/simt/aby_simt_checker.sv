// Stack and mask invariants of SIMT control, bound into aby_simt
module aby_simt_checker
  import aby_pkg::*;
#(
    parameter int unsigned STACK_DEPTH = 16,
    parameter int unsigned DEPTH_W = 5,
    parameter int unsigned ENTRY_W = 65,
    parameter int unsigned QUEUE_DEPTH = WARPS,
    parameter int unsigned COUNT_W = 7
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             launch_valid,
    input warp_t                            launch_warp,
    input logic                             engine_take,
    input warp_t                            warp,
    input logic                             do_push,
    input logic                             do_pop,
    input logic                             set_active,
    input mask_t                            next_active,
    input logic                             set_live,
    input logic                             do_redirect,
    input logic                             do_resolve,
    input logic                             do_end,
    input logic                             do_arrive,
    input logic                             do_fault,
    input logic  [ENTRY_W-1:0]              push_entry,
    input logic  [ENTRY_W-1:0]              cur_top,
    input logic  [DEPTH_W-1:0]              cur_depth,
    input logic  [  WARPS-1:0][DEPTH_W-1:0] depth,
    input mask_t [  WARPS-1:0]              active,
    input mask_t [  WARPS-1:0]              live,
    input logic  [  WARPS-1:0]              alive,
    input logic  [COUNT_W-1:0]              queue_count,
    input logic                             queue_push,
    input logic                             queue_pop,
    input logic                             cascade_valid,
    input warp_t                            cascade_warp
);

  localparam int unsigned DIVERGENT_BIT = ENTRY_W - 1;
  localparam int unsigned STACK_W = $clog2(STACK_DEPTH);

  // Queue bounds
  assert property (@(posedge clk) disable iff (!rst_n) 32'(queue_count) <= QUEUE_DEPTH)
  else $error("simt: outcome queue holds %0d entries", queue_count);

  assert property (@(posedge clk) disable iff (!rst_n)
    queue_push && 32'(queue_count) == QUEUE_DEPTH |-> queue_pop)
  else $error("simt: outcome queue overflow");

  assert property (@(posedge clk) disable iff (!rst_n) queue_pop |-> queue_count != '0)
  else $error("simt: outcome queue underflow");

  // Depth and mask bounds, except while an exit pops through empty entries
  logic [WARPS-1:0] settled;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      settled[w] = alive[w] && !(cascade_valid && cascade_warp == warp_t'(w))
                 && !(engine_take && set_live && warp == warp_t'(w));
    end
  end

  for (genvar w = 0; w < WARPS; w++) begin : g_warp
    assert property (@(posedge clk) disable iff (!rst_n) 32'(depth[w]) <= STACK_DEPTH)
    else $error("simt: warp %0d stack depth %0d", w, depth[w]);

    assert property (@(posedge clk) disable iff (!rst_n)
      settled[w] |-> (active[w] & ~live[w]) == '0)
    else $error("simt: warp %0d active mask %h outside live mask %h", w, active[w], live[w]);

    assert property (@(posedge clk) disable iff (!rst_n) settled[w] |-> active[w] != '0)
    else $error("simt: live warp %0d has an empty active mask", w);
  end

  // Faults leave the warp as it was
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_take && do_fault |-> !(do_push || do_pop || set_active || set_live || do_redirect
                                  || do_resolve || do_end || do_arrive))
  else $error("simt: warp %0d faulted and changed its state", warp);

  // A stopped warp holds its masks and depth until it is launched again
  for (genvar w = 0; w < WARPS; w++) begin : g_stopped
    assert property (@(posedge clk) disable iff (!rst_n)
      !alive[w] && !(launch_valid && launch_warp == warp_t'(w)) |=> $stable(
        active[w]
    ) && $stable(
        live[w]
    ) && $stable(
        depth[w]
    ))
    else $error("simt: stopped warp %0d changed its masks or depth", w);
  end

  // A popped mask, ANDed with live, is what the warp continues with
  assert property (@(posedge clk) disable iff (!rst_n)
    engine_take && set_active |-> (next_active & ~live[warp]) == '0 || set_live)
  else $error("simt: warp %0d continues with lanes that are not live", warp);

  // Shadow stack: every pop returns the entry pushed last, and a reconvergence
  // entry popped with no exit since its push restores the exact SSY mask.
  logic  [ENTRY_W-1:0] shadow        [WARPS] [STACK_DEPTH];
  mask_t               shadow_live   [WARPS] [STACK_DEPTH];
  logic  [DEPTH_W-1:0] shadow_depth  [WARPS];
  logic  [ENTRY_W-1:0] expected;
  mask_t               expected_live;
  logic  [STACK_W-1:0] push_index;
  logic  [STACK_W-1:0] top_index;

  assign push_index = STACK_W'(shadow_depth[warp]);
  assign top_index = STACK_W'(shadow_depth[warp] - 1'b1);
  assign expected = shadow[warp][top_index];
  assign expected_live = shadow_live[warp][top_index];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < WARPS; w++) begin
        shadow_depth[w] <= '0;
      end
    end else begin
      if (engine_take && do_push) begin
        assert (shadow_depth[warp] == cur_depth)
        else $error("simt: warp %0d depth %0d, shadow %0d", warp, cur_depth, shadow_depth[warp]);
        if (32'(shadow_depth[warp]) < STACK_DEPTH) begin
          shadow[warp][push_index] <= push_entry;
          shadow_live[warp][push_index] <= live[warp];
          shadow_depth[warp] <= shadow_depth[warp] + 1'b1;
        end
      end

      if (engine_take && do_pop) begin
        assert (shadow_depth[warp] != '0 && shadow_depth[warp] == cur_depth)
        else
          $error(
              "simt: warp %0d pop at depth %0d, shadow %0d", warp, cur_depth, shadow_depth[warp]
          );
        assert (cur_top == expected)
        else $error("simt: warp %0d popped %h, pushed %h", warp, cur_top, expected);
        if (!expected[DIVERGENT_BIT] && set_active && !set_live
            && live[warp] == expected_live) begin
          assert (next_active == mask_t'(expected))
          else
            $error(
                "simt: warp %0d reconverged to %h, SSY saved %h",
                warp,
                next_active,
                mask_t'(expected)
            );
        end
        shadow_depth[warp] <= shadow_depth[warp] - 1'b1;
      end

      if (launch_valid) begin
        shadow_depth[launch_warp] <= '0;
      end
    end
  end

endmodule

`ifndef SYNTHESIS
bind aby_simt aby_simt_checker #(
    .STACK_DEPTH(STACK_DEPTH),
    .DEPTH_W    (DEPTH_W),
    .ENTRY_W    (ENTRY_W),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .COUNT_W    (QUEUE_W + 1)
) u_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .launch_valid (launch.valid),
    .launch_warp  (launch.warp),
    .engine_take  (engine_take),
    .warp         (warp),
    .do_push      (do_push),
    .do_pop       (do_pop),
    .set_active   (set_active),
    .next_active  (next_active),
    .set_live     (set_live),
    .do_redirect  (do_redirect),
    .do_resolve   (do_resolve),
    .do_end       (do_end),
    .do_arrive    (do_arrive),
    .do_fault     (do_fault),
    .push_entry   (push_entry),
    .cur_top      (cur_top),
    .cur_depth    (cur_depth),
    .depth        (depth),
    .active       (active),
    .live         (live),
    .alive        (alive),
    .queue_count  (queue_count),
    .queue_push   (queue_push),
    .queue_pop    (queue_pop),
    .cascade_valid(cascade_valid),
    .cascade_warp (cascade_warp)
);
`endif
