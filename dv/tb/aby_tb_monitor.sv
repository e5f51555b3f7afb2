// Retirement monitor, bound into aby_sm. Every issued warp instruction is stepped in the
// reference model, and every write-back and LSU register write is compared against it.
module aby_tb_monitor
  import aby_pkg::*;
  import aby_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,
  aby_issue_if issue,
  aby_wb_if wb_alu,
  aby_wb_if wb_fpu,
  aby_wb_if wb_div,
  aby_wb_if wb_lsu,
  aby_mrfwr_if mrfwr_lsu,
  aby_launch_if launch,
  aby_ctx_if ctx
);

  longint cycle;

  // Least number of ambiguous matches, from +ambiguous_min=N, checked with the summary
  initial begin
    string text;
    longint count;
    if ($value$plusargs("ambiguous_min=%s", text)) begin
      count = 0;
      if (text.len() == 0 || text.len() > 9)
        $fatal(1, "+ambiguous_min=%s: give a count of one to nine decimal digits", text);
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] < "0" || text[i] > "9")
          $fatal(1, "+ambiguous_min=%s: give a count of one to nine decimal digits", text);
        count = count * 10 + longint'(text[i] - "0");
      end
      tb_ambiguous_min(count);
    end else if ($test$plusargs("ambiguous_min")) begin
      $fatal(1, "+ambiguous_min: give a count, as in +ambiguous_min=4");
    end
  end

  function automatic bit [1023:0] widen(input lane_data_t data);
    bit [1023:0] wide;
    wide = '0;
    wide[LANES*32-1:0] = data;
    return wide;
  endfunction

  task automatic write_back(input int port, input logic valid, input logic ready, input warp_t warp,
                            input seq_t seq, input logic [31:0] pc, input mask_t mask,
                            input reg_t rd, input logic rd_en, input logic rd_fp, input logic wr_en,
                            input beat_t beat, input logic last, input lane_data_t data);
    if (valid && ready) begin
      tb_wb(port, int'(warp), int'(seq), int'(pc), int'(mask), int'(rd), int'(rd_en), int'(rd_fp),
            int'(wr_en), BEATS > 1 ? int'(beat) : 0, int'(last), LANES, widen(data),
            int'(ctx.warp_killed[warp]));
    end
  endtask

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      tb_set_cycle(cycle);

      // kernels, CTAs and warps
      if (ctx.kernel_start) tb_kernel_start();
      if (launch.valid) begin
        tb_warp_launch(int'(launch.warp), int'(launch.cta), int'(launch.pc), int'(launch.mask),
                       int'(ctx.warp_index[launch.warp]), int'(ctx.cta_id[launch.cta].x),
                       int'(ctx.cta_id[launch.cta].y), int'(ctx.cta_id[launch.cta].z));
      end

      // Issue, slot 0 first. The decoded fields go along, because seq wraps while a load,
      // atomic or divide of the warp is still outstanding, and completions are matched on them.
      for (int i = 0; i < ISSUE_W; i++) begin
        if (issue.valid[i] && issue.ready[i]) begin
          tb_issue(int'(issue.inst[i].warp), int'(issue.inst[i].seq), int'(issue.inst[i].uop.pc),
                   int'(issue.inst[i].mask), int'(issue.inst[i].uop.unit),
                   int'(issue.inst[i].uop.rd_en), int'(issue.inst[i].uop.rd),
                   int'(issue.inst[i].uop.rd_fp));
        end
      end

      // register data of global loads and atomics
      if (mrfwr_lsu.valid && mrfwr_lsu.ready) begin
        tb_mrfwr(int'(mrfwr_lsu.warp), int'(mrfwr_lsu.seq), int'(mrfwr_lsu.rd),
                 BEATS > 1 ? int'(mrfwr_lsu.beat) : 0, int'(mrfwr_lsu.mask), LANES, widen(
                 mrfwr_lsu.data));
      end

      // write-back ports
      write_back(0, wb_alu.valid, wb_alu.ready, wb_alu.warp, wb_alu.seq, wb_alu.pc, wb_alu.mask,
                 wb_alu.rd, wb_alu.rd_en, wb_alu.rd_fp, wb_alu.wr_en, wb_alu.beat, wb_alu.last,
                 wb_alu.data);
      write_back(1, wb_fpu.valid, wb_fpu.ready, wb_fpu.warp, wb_fpu.seq, wb_fpu.pc, wb_fpu.mask,
                 wb_fpu.rd, wb_fpu.rd_en, wb_fpu.rd_fp, wb_fpu.wr_en, wb_fpu.beat, wb_fpu.last,
                 wb_fpu.data);
      write_back(2, wb_div.valid, wb_div.ready, wb_div.warp, wb_div.seq, wb_div.pc, wb_div.mask,
                 wb_div.rd, wb_div.rd_en, wb_div.rd_fp, wb_div.wr_en, wb_div.beat, wb_div.last,
                 wb_div.data);
      write_back(3, wb_lsu.valid, wb_lsu.ready, wb_lsu.warp, wb_lsu.seq, wb_lsu.pc, wb_lsu.mask,
                 wb_lsu.rd, wb_lsu.rd_en, wb_lsu.rd_fp, wb_lsu.wr_en, wb_lsu.beat, wb_lsu.last,
                 wb_lsu.data);

      // A kill counts after the issues and completions of its own cycle, so an instruction
      // issued in that cycle is still stepped and one completing in it is performed
      if (ctx.kill_valid) tb_cta_kill(int'(ctx.kill_cta));

      if (launch.done_valid) begin
        tb_warp_done(int'(launch.done_warp), int'(ctx.warp_killed[launch.done_warp]));
      end
    end
  end

  // Boundary handshakes: a payload holds while valid waits for ready
  for (genvar i = 0; i < ISSUE_W; i++) begin : g_issue_stable
    assert property (@(posedge clk) disable iff (!rst_n)
      issue.valid[i] && !issue.ready[i] |=> issue.valid[i] && $stable(
        issue.inst[i]
    ))
    else tb_error("issue slot payload changed while stalled");
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    wb_lsu.valid && !wb_lsu.ready |=> wb_lsu.valid && $stable(
      wb_lsu.seq
  ) && $stable(
      wb_lsu.data
  ))
  else tb_error("LSU write-back payload changed while stalled");

  assert property (@(posedge clk) disable iff (!rst_n)
    mrfwr_lsu.valid && !mrfwr_lsu.ready |=> mrfwr_lsu.valid && $stable(
      mrfwr_lsu.data
  ))
  else tb_error("LSU MRF write payload changed while stalled");

  // The large build never issues two instructions of one warp in a cycle
  if (ISSUE_W > 1) begin : g_dual
    assert property (@(posedge clk) disable iff (!rst_n)
      issue.valid[0] && issue.valid[1] |-> issue.inst[0].warp != issue.inst[1].warp)
    else tb_error("both issue slots carry the same warp");
  end

endmodule

bind aby_sm aby_tb_monitor u_tb_monitor (
  .clk      (clk),
  .rst_n    (rst_n),
  .issue    (issue),
  .wb_alu   (wb_alu),
  .wb_fpu   (wb_fpu),
  .wb_div   (wb_div),
  .wb_lsu   (wb_lsu),
  .mrfwr_lsu(mrfwr_lsu),
  .launch   (launch),
  .ctx      (ctx)
);
