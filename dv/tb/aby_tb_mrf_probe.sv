// MRF traffic by cause and bank conflicts, bound into aby_mrf. Writes are
// counted as they enter the write queue, by the cause each port gives. Reads
// are counted at the bank grant and charged, thread by thread, to the cause of
// the last MRF write of each thread of that warp register.
module aby_tb_mrf_probe
  import aby_pkg::*;
  import aby_tb_pkg::*;
#(
  parameter int unsigned HOLDERS = COLLECTORS + ISSUE_W,
  parameter int unsigned SOURCES = 3,
  parameter int unsigned PORTS = 4
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input logic         [  PORTS-1:0]              push,
  input warp_t        [  PORTS-1:0]              push_warp,
  input reg_t         [  PORTS-1:0]              push_rd,
  input beat_t        [  PORTS-1:0]              push_beat,
  input lane_mask_t   [  PORTS-1:0]              push_mask,
  input mrfwr_cause_e [  PORTS-1:0]              push_cause,
  input warp_t        [HOLDERS-1:0]              hold_warp,
  input reg_t         [HOLDERS-1:0][SOURCES-1:0] hold_src,
  input logic         [HOLDERS-1:0][SOURCES-1:0] req,
  input logic         [HOLDERS-1:0][SOURCES-1:0] req_blocked,
  input beat_t        [HOLDERS-1:0][SOURCES-1:0] req_beat,
  input logic         [HOLDERS-1:0][SOURCES-1:0] read_grant,
  input logic         [MRF_BANKS-1:0]            write_req,
  input logic         [MRF_BANKS-1:0]            write_grant,
  input logic         [MRF_BANKS-1:0]            dbg_grant
);

  localparam int CAUSES = 8;
  localparam string CAUSE_NAME[CAUSES] = '{
      "load", "launch", "evict", "flush", "partial", "accum", "uncached", "spill"
  };

  // Read classes, from the cause of the thread's last write
  localparam int READ_CLASSES = 5;
  localparam string READ_NAME[READ_CLASSES] = '{
      "never_cached", "evicted", "flushed", "partial", "unknown"
  };

  function automatic int read_class(input int cause);
    case (cause)
      MRFWR_EVICT: return 1;
      MRFWR_FLUSH: return 2;
      MRFWR_PARTIAL, MRFWR_SPILL: return 3;
      MRFWR_LOAD, MRFWR_LAUNCH, MRFWR_ACCUM, MRFWR_UNCACHED: return 0;
      default: return 4;
    endcase
  endfunction

  // Last write cause of every thread of every warp register, CAUSES when never written
  byte last_cause[WARPS][REGS][THREADS];

  // RFC write-back on either RFC port this cycle, for the testbench's choice of reset points
  logic rfc_push;
  assign rfc_push = push[0] || push[1];

  longint write_beats[CAUSES];
  longint read_threads[READ_CLASSES];
  longint read_beats;
  longint write_grants;
  longint debug_reads;
  longint conflicts;

  // Writes pushed while one bank's oldest write waits for its grant, longest run so far
  longint wait_pushes[MRF_BANKS];
  longint wait_pushes_most;
  longint wait_pushes_min;
  initial begin
    if (!$value$plusargs("mrf_wait_pushes_min=%d", wait_pushes_min)) wait_pushes_min = 0;
  end

  // Registers that a case expects never to reach the MRF, and the first write of one
  logic [63:0] quiet_regs;
  longint quiet_writes;
  string quiet_first;
  initial begin
    quiet_regs = '0;
    void'($value$plusargs("mrf_quiet_regs=%h", quiet_regs));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (last_cause[w, r, t]) last_cause[w][r][t] <= CAUSES;
      foreach (write_beats[c]) write_beats[c] <= 0;
      foreach (read_threads[c]) read_threads[c] <= 0;
      read_beats <= 0;
      write_grants <= 0;
      debug_reads <= 0;
      conflicts <= 0;
      quiet_writes <= 0;
      quiet_first <= "";
      foreach (wait_pushes[b]) wait_pushes[b] <= 0;
      wait_pushes_most <= 0;
    end else begin
      int losing;
      int granted;
      int grants;
      int debug;
      longint threads[READ_CLASSES];
      longint pushed[CAUSES];
      losing = 0;
      granted = 0;
      grants = 0;
      debug = 0;
      foreach (threads[c]) threads[c] = 0;
      foreach (pushed[c]) pushed[c] = 0;

      // reads granted this cycle, classified before this cycle's pushes
      for (int h = 0; h < HOLDERS; h++) begin
        for (int s = 0; s < SOURCES; s++) begin
          if (req[h][s] && !req_blocked[h][s] && !read_grant[h][s]) losing++;
          if (read_grant[h][s]) begin
            granted++;
            for (int l = 0; l < LANES; l++)
              threads[read_class(int'(last_cause[hold_warp[h]][hold_src[h][s]][int'(req_beat[h][s])*LANES+l]))]++;
          end
        end
      end
      for (int b = 0; b < MRF_BANKS; b++) begin
        if (write_req[b] && !write_grant[b]) losing++;
        if (write_grant[b]) grants++;
        if (dbg_grant[b]) debug++;
      end
      debug_reads <= debug_reads + debug;
      conflicts <= conflicts + losing;
      read_beats <= read_beats + granted;
      write_grants <= write_grants + grants;
      foreach (threads[c]) read_threads[c] <= read_threads[c] + threads[c];

      // writes entering the queue
      for (int p = 0; p < PORTS; p++) begin
        if (push[p]) begin
          pushed[push_cause[p]]++;
          if (quiet_regs[push_rd[p]]) begin
            quiet_writes <= quiet_writes + 1;
            if (quiet_writes == 0)
              quiet_first <= $sformatf("warp %0d register %0d beat %0d cause %s at %0t", push_warp[p],
                                       push_rd[p], push_beat[p], CAUSE_NAME[push_cause[p]], $time);
          end

          // The launch write of the hidden register starts the warp, so older causes go.
          // The first write of a register also stores the lanes its mask leaves off.
          if (push_cause[p] == MRFWR_LAUNCH && push_rd[p] == reg_t'(HIDDEN_REG)) begin
            for (int r = 1; r < REGS; r++)
              for (int t = 0; t < THREADS; t++) last_cause[push_warp[p]][r][t] <= CAUSES;
          end
          for (int l = 0; l < LANES; l++) begin
            automatic int t = int'(push_beat[p]) * LANES + l;
            if (push_mask[p][l] || last_cause[push_warp[p]][push_rd[p]][t] == CAUSES)
              last_cause[push_warp[p]][push_rd[p]][t] <= byte'(push_cause[p]);
          end
        end
      end
      foreach (pushed[c]) write_beats[c] <= write_beats[c] + pushed[c];

      // pushes passing a waiting write
      begin
        longint arrivals;
        longint most;
        arrivals = 0;
        for (int p = 0; p < PORTS; p++) arrivals += longint'(push[p]);
        most = wait_pushes_most;
        for (int b = 0; b < MRF_BANKS; b++) begin
          if (write_req[b] && !write_grant[b]) begin
            wait_pushes[b] <= wait_pushes[b] + arrivals;
            if (wait_pushes[b] + arrivals > most) most = wait_pushes[b] + arrivals;
          end else begin
            wait_pushes[b] <= 0;
          end
        end
        wait_pushes_most <= most;
      end
    end
  end

  function automatic longint load_beats();
    return write_beats[MRFWR_LOAD];
  endfunction

  // Writes in beats and reads in threads are turned into warp registers, and their sums are
  // compared with the SM's own counters. Bank conflicts must match exactly.
  function automatic void report(input longint sm_reads, input longint sm_writes,
                                 input longint sm_conflicts);
    string line;
    longint beats;
    beats = 0;
    line = "probe: mrf writes";
    for (int c = 0; c < CAUSES; c++) begin
      line = {line, $sformatf(" %s=%.1f", CAUSE_NAME[c], real'(write_beats[c]) / BEATS)};
      beats += write_beats[c];
    end
    $display("%s total=%.1f", line, real'(beats) / BEATS);
    line = "probe: mrf reads";
    for (int c = 0; c < READ_CLASSES; c++)
      line = {line, $sformatf(" %s=%.1f", READ_NAME[c], real'(read_threads[c]) / THREADS)};
    $display("%s total=%.1f debug=%0d", line, real'(read_beats) / BEATS, debug_reads);
    $display("probe: bank conflicts %0d", conflicts);
    $display("probe: most writes pushed while one bank's write waited %0d", wait_pushes_most);
    if (wait_pushes_most < wait_pushes_min)
      tb_error($sformatf("at most %0d writes were pushed while a bank's write waited, the case asks for %0d",
                         wait_pushes_most, wait_pushes_min));
    if (quiet_regs != 0) begin
      $display("probe: mrf writes of registers 0x%016x: %0d", quiet_regs, quiet_writes);
      if (quiet_writes != 0)
        tb_error($sformatf("%0d MRF writes of registers the case keeps out of the MRF, the first %s",
                           quiet_writes, quiet_first));
    end
    if (sm_conflicts != conflicts)
      tb_error($sformatf("counter bank conflicts reads %0d, the testbench counted %0d losing requests",
                         sm_conflicts, conflicts));
    if (beats != write_grants)
      tb_error($sformatf("%0d write beats entered the MRF write queue and %0d left it", beats,
                         write_grants));
    // A small-build register access can be one beat or two, and the counters count registers,
    // so beats match them exactly only in the large build
    if (BEATS == 1 && sm_writes != beats)
      tb_error($sformatf("counter MRF writes reads %0d, the write queue took %0d beats of %0d",
                         sm_writes, beats, BEATS));
    if (BEATS == 1 && sm_reads != read_beats)
      tb_error($sformatf("counter MRF reads reads %0d, the banks granted %0d read beats of %0d",
                         sm_reads, read_beats, BEATS));
  endfunction

endmodule

bind aby_mrf aby_tb_mrf_probe #(
  .HOLDERS(HOLDERS),
  .SOURCES(SOURCES)
) u_tb_mrf_probe (
  .clk        (clk),
  .rst_n      (rst_n),
  // The RFC ports push on the credit of the cycle before, so valid alone is a push
  .push       ({wr_ctrl.valid & wr_ctrl.ready, wr_lsu.valid & wr_lsu.ready,
                wr_rfc1.valid, wr_rfc0.valid}),
  .push_warp  ({wr_ctrl.warp, wr_lsu.warp, wr_rfc1.warp, wr_rfc0.warp}),
  .push_rd    ({wr_ctrl.rd, wr_lsu.rd, wr_rfc1.rd, wr_rfc0.rd}),
  .push_beat  ({wr_ctrl.beat, wr_lsu.beat, wr_rfc1.beat, wr_rfc0.beat}),
  .push_mask  ({wr_ctrl.mask, wr_lsu.mask, wr_rfc1.mask, wr_rfc0.mask}),
  .push_cause ({wr_ctrl.cause, wr_lsu.cause, wr_rfc1.cause, wr_rfc0.cause}),
  .hold_warp  (hold_warp),
  .hold_src   (hold_src),
  .req        (req),
  .req_blocked(req_blocked),
  .req_beat   (req_beat),
  .read_grant (read_grant),
  .write_req  (write_req),
  .write_grant(write_grant),
  .dbg_grant  (dbg_grant)
);
