// Wait of tagged load-store completions behind held results on the load-store write-back port
module aby_tb_wb_probe
  import aby_pkg::*;
  import aby_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  aby_wb_if wb_lsu,
  aby_mrfwr_if mrfwr_lsu,
  aby_dmem_if dmem,
  aby_launch_if launch,
  aby_ctx_if ctx
);

  // A load or atomic whose data went to the MRF write queue is complete once the queue has
  // taken the last beat of its last line, and a store once the L1 has taken its last line.
  // From then on it only waits for the port. We count the cycles of that wait in which the
  // port carried held data or nothing at all.
  // Cycles refused by the register path and other completions are left out, because row G10
  // and the order of completions cover them. Instructions are keyed by their full issue number
  // from the model, since seq wraps while a load or atomic waits for the L2.
  int     lines_written [WARPS][longint];
  longint complete_at   [WARPS][longint];
  longint behind_at     [WARPS][longint];

  longint cycle;
  longint behind_total;
  longint held_beats;
  longint measured;
  longint stores;
  longint longest_wait;
  longint longest_behind;
  int     behind_limit;

  initial begin
    if (!$value$plusargs("completion_behind_max=%d", behind_limit)) behind_limit = 64;
  end

  logic port_refused;
  logic port_other;
  assign port_refused = wb_lsu.valid && !wb_lsu.ready;
  assign port_other   = wb_lsu.valid && wb_lsu.ready && !wb_lsu.global_load;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      behind_total <= 0;
      held_beats <= 0;
      measured <= 0;
      stores <= 0;
      longest_wait <= 0;
      longest_behind <= 0;
      for (int w = 0; w < WARPS; w++) begin
        lines_written[w].delete();
        complete_at[w].delete();
        behind_at[w].delete();
      end
    end else begin
      cycle <= cycle + 1;
      if (!port_refused && !port_other) behind_total <= behind_total + 1;
      if (wb_lsu.valid && wb_lsu.ready && wb_lsu.global_load) held_beats <= held_beats + 1;

      // Line writes of the response stage. The records are associative arrays, whose delete()
      // acts at once, so they take blocking assignments and the steps below keep this order.
      if (mrfwr_lsu.valid && mrfwr_lsu.ready && int'(mrfwr_lsu.beat) == BEATS - 1) begin
        automatic int w = int'(mrfwr_lsu.warp);
        automatic longint n = tb_mrfwr_number(w, int'(mrfwr_lsu.seq), int'(mrfwr_lsu.rd),
                                              BEATS > 1 ? int'(mrfwr_lsu.beat) : 0,
                                              int'(mrfwr_lsu.mask), LANES, cycle);
        if (n >= 0) begin
          automatic int expected = tb_result_lines(w, n);
          automatic int written = lines_written[w].exists(n) ? lines_written[w][n] + 1 : 1;
          lines_written[w][n] = written;
          if (expected > 0 && written == expected) begin
            complete_at[w][n] = cycle;
            behind_at[w][n]   = behind_total + longint'(!port_refused && !port_other);
          end
        end
      end

      // last line of a store taken by the L1
      if (dmem.req_valid && dmem.req_ready) begin
        automatic int w = int'(dmem.req_warp);
        automatic longint n = tb_dmem_request(w, int'(dmem.req_kind));
        if (n >= 0 && dmem.req_kind == DMEM_STORE) begin
          complete_at[w][n] = cycle;
          behind_at[w][n]   = behind_total + longint'(!port_refused && !port_other);
          stores <= stores + 1;
        end
      end

      // completion
      if (wb_lsu.valid && wb_lsu.ready && wb_lsu.last) begin
        automatic int w = int'(wb_lsu.warp);
        automatic longint n = tb_wb_number(3, w, int'(wb_lsu.seq), int'(wb_lsu.pc),
                                           int'(wb_lsu.mask), int'(wb_lsu.rd),
                                           int'(wb_lsu.rd_en), int'(wb_lsu.rd_fp), cycle);
        if (n >= 0 && complete_at[w].exists(n) && !ctx.warp_killed[w]) begin
          automatic longint waited = cycle - complete_at[w][n];
          automatic longint behind = behind_total - behind_at[w][n];
          measured <= measured + 1;
          if (waited > longest_wait) longest_wait <= waited;
          if (behind > longest_behind) longest_behind <= behind;
          assert (behind <= longint'(behind_limit))
          else
            tb_error($sformatf(
                "warp %0d seq %0d: tagged completion waited %0d cycles, %0d of them behind held results or an idle port (bound %0d)",
                w, int'(wb_lsu.seq), waited, behind, behind_limit
            ));
        end
        if (n >= 0) begin
          lines_written[w].delete(n);
          complete_at[w].delete(n);
          behind_at[w].delete(n);
        end
      end

      // a relaunched slot starts clean
      if (launch.valid) begin
        lines_written[launch.warp].delete();
        complete_at[launch.warp].delete();
        behind_at[launch.warp].delete();
      end
    end
  end

  function automatic void report();
    $display(
        "probe: tagged completions measured %0d, stores sent %0d, longest wait %0d, longest behind held results %0d (bound %0d), held beats %0d",
        measured, stores, longest_wait, longest_behind, behind_limit, held_beats);
  endfunction

endmodule

bind aby_sm aby_tb_wb_probe u_tb_wb_probe (
  .clk      (clk),
  .rst_n    (rst_n),
  .wb_lsu   (wb_lsu),
  .mrfwr_lsu(mrfwr_lsu),
  .dmem     (dmem),
  .launch   (launch),
  .ctx      (ctx)
);
