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

  localparam int SEQS = 256;

  // A load or atomic whose data went to the MRF write queue is complete once the queue has
  // taken the last beat of its last line, and a store once the L1 has taken its last line.
  // From then on it only waits for the port. We count the cycles of that wait in which the
  // port carried held data or nothing at all.
  // Cycles refused by the register path and other completions are left out, because row G10
  // and the order of completions cover them.
  int     lines_written [WARPS][SEQS];
  longint complete_at   [WARPS][SEQS];
  longint behind_at     [WARPS][SEQS];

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
        for (int s = 0; s < SEQS; s++) begin
          lines_written[w][s] <= 0;
          complete_at[w][s] <= -1;
        end
      end
    end else begin
      cycle <= cycle + 1;
      if (!port_refused && !port_other) behind_total <= behind_total + 1;
      if (wb_lsu.valid && wb_lsu.ready && wb_lsu.global_load) held_beats <= held_beats + 1;

      // line writes of the response stage
      if (mrfwr_lsu.valid && mrfwr_lsu.ready && int'(mrfwr_lsu.beat) == BEATS - 1) begin
        automatic int w = int'(mrfwr_lsu.warp);
        automatic int s = int'(mrfwr_lsu.seq);
        automatic int expected = tb_result_lines(w, s);
        lines_written[w][s] <= lines_written[w][s] + 1;
        if (expected > 0 && lines_written[w][s] + 1 == expected) begin
          complete_at[w][s] <= cycle;
          behind_at[w][s]   <= behind_total + longint'(!port_refused && !port_other);
        end
      end

      // last line of a store taken by the L1
      if (dmem.req_valid && dmem.req_ready) begin
        automatic int w = int'(dmem.req_warp);
        automatic int s = tb_dmem_request(w, int'(dmem.req_kind));
        if (s >= 0 && dmem.req_kind == DMEM_STORE) begin
          complete_at[w][s] <= cycle;
          behind_at[w][s]   <= behind_total + longint'(!port_refused && !port_other);
          stores <= stores + 1;
        end
      end

      // completion
      if (wb_lsu.valid && wb_lsu.ready && wb_lsu.last) begin
        automatic int w = int'(wb_lsu.warp);
        automatic int s = int'(wb_lsu.seq);
        if (complete_at[w][s] >= 0 && !ctx.warp_killed[w]) begin
          automatic longint waited = cycle - complete_at[w][s];
          automatic longint behind = behind_total - behind_at[w][s];
          measured <= measured + 1;
          if (waited > longest_wait) longest_wait <= waited;
          if (behind > longest_behind) longest_behind <= behind;
          assert (behind <= longint'(behind_limit))
          else
            tb_error($sformatf(
                "warp %0d seq %0d: tagged completion waited %0d cycles, %0d of them behind held results or an idle port (bound %0d)",
                w, s, waited, behind, behind_limit
            ));
        end
        lines_written[w][s] <= 0;
        complete_at[w][s]   <= -1;
      end

      // a relaunched slot starts clean
      if (launch.valid) begin
        for (int s = 0; s < SEQS; s++) begin
          lines_written[launch.warp][s] <= 0;
          complete_at[launch.warp][s]   <= -1;
        end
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
