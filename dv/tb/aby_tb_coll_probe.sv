// Collector occupancy, allocation and direct-path probe, bound into aby_mrf.
// Every cycle a held collector is charged to one phase, and every instruction
// offered by R2 is counted as taken or refused, with the reason it needed a
// collector.
module aby_tb_coll_probe
  import aby_pkg::*;
  import aby_tb_pkg::*;
#(
  parameter int unsigned HOLDERS = COLLECTORS + ISSUE_W,
  parameter int unsigned SOURCES = 3
) (
  input logic                                                  clk,
  input logic                                                  rst_n,
  input logic   [ ISSUE_W-1:0]                                 offer,
  input logic   [ ISSUE_W-1:0]                                 accept,
  input logic   [ ISSUE_W-1:0]                                 accept_collector,
  input logic   [ ISSUE_W-1:0][SOURCES-1:0][BEATS-1:0]         accept_pend,
  input issue_t [ ISSUE_W-1:0]                                 offer_inst,
  input logic   [ HOLDERS-1:0]                                 hold_valid,
  input warp_t  [ HOLDERS-1:0]                                 hold_warp,
  input logic   [ HOLDERS-1:0][SOURCES-1:0][BEATS-1:0]         hold_pend,
  input logic   [MRF_BANKS-1:0]                                ret_valid,
  input logic   [MRF_BANKS-1:0][$clog2(HOLDERS)-1:0]           ret_holder,
  input logic   [ HOLDERS-1:0]                                 eligible,
  input logic   [ HOLDERS-1:0]                                 hold_release,
  input logic   [ HOLDERS-1:0]                                 hold_advance,
  input logic   [ HOLDERS-1:0][SOURCES-1:0]                    req,
  input logic   [ HOLDERS-1:0][SOURCES-1:0]                    req_blocked,
  input logic   [ HOLDERS-1:0][SOURCES-1:0]                    read_grant,
  input logic   [ HOLDERS-1:0][HOLDERS-1:0]                    older,
  input logic   [MRF_BANKS-1:0]                                write_grant,
  input logic   [MRF_BANKS-1:0]                                write_req,
  input logic                                                  write_first,
  input logic                                                  any_blocked
);

  // Phases of a held collector, first match wins
  typedef enum int {
    PHASE_DISPATCH,
    PHASE_READ,
    PHASE_QUEUED,
    PHASE_LOST_WRITE,
    PHASE_LOST_READ,
    PHASE_FILL,
    PHASE_ORDER,
    PHASE_UNIT
  } phase_e;
  localparam int PHASES = 8;
  localparam string PHASE_NAME[PHASES] = '{
      "dispatch", "read", "queued", "lost_write", "lost_read", "fill", "order", "unit"
  };
  localparam int HOLD_BINS = 8;

  longint phase_cycles[PHASES];
  longint allocations;
  longint busy_cycles;
  longint all_busy_cycles;
  longint offered;
  longint taken;
  longint refused;
  longint refused_releasing;
  longint two_offered;
  longint direct_offered;
  longint direct_taken;
  longint ordered_offered;
  longint ordered_taken;
  longint write_first_cycles;
  longint blocked_cycles;
  longint hold_hist[HOLD_BINS + 1];
  longint held_for[COLLECTORS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      foreach (phase_cycles[p]) phase_cycles[p] <= 0;
      foreach (hold_hist[b]) hold_hist[b] <= 0;
      foreach (held_for[c]) held_for[c] <= 0;
      allocations <= 0;
      busy_cycles <= 0;
      all_busy_cycles <= 0;
      offered <= 0;
      taken <= 0;
      refused <= 0;
      refused_releasing <= 0;
      two_offered <= 0;
      direct_offered <= 0;
      direct_taken <= 0;
      ordered_offered <= 0;
      ordered_taken <= 0;
      write_first_cycles <= 0;
      blocked_cycles <= 0;
    end else begin
      longint phases[PHASES];
      longint binned[HOLD_BINS + 1];
      int held;
      int wants;
      int releasing;
      logic [HOLDERS-1:0] hold_inflight;
      foreach (phases[p]) phases[p] = 0;
      foreach (binned[b]) binned[b] = 0;
      hold_inflight = '0;
      for (int b = 0; b < MRF_BANKS; b++) if (ret_valid[b]) hold_inflight[ret_holder[b]] = 1'b1;
      held = 0;
      wants = 0;
      releasing = 0;

      // phase of each held collector
      for (int c = 0; c < COLLECTORS; c++) begin
        phase_e phase;
        if (!hold_valid[c]) continue;
        held++;
        if (hold_release[c]) releasing++;
        if (hold_release[c] || hold_advance[c]) begin
          phase = PHASE_DISPATCH;
        end else if (read_grant[c] != '0) begin
          phase = PHASE_READ;
        end else if (hold_pend[c] != '0) begin
          phase = PHASE_LOST_READ;
          for (int j = 0; j < SOURCES; j++) begin
            if (hold_pend[c][j] != '0 && req_blocked[c][j]) phase = PHASE_QUEUED;
          end
          if (phase == PHASE_LOST_READ && (write_grant != '0)) begin
            phase = PHASE_LOST_WRITE;
            for (int j = 0; j < SOURCES; j++) begin
              if (req[c][j] && !read_grant[c][j]) begin
                for (int k = 0; k < HOLDERS; k++) begin
                  if (read_grant[k] != '0 && older[k][c]) phase = PHASE_LOST_READ;
                end
              end
            end
          end
        end else if (hold_inflight[c]) begin
          phase = PHASE_FILL;
        end else if (!eligible[c]) begin
          phase = PHASE_ORDER;
        end else begin
          phase = PHASE_UNIT;
        end
        phases[phase]++;
        if (hold_release[c]) begin
          automatic longint span = held_for[c] + 1;
          binned[span > HOLD_BINS ? HOLD_BINS : span - 1]++;
        end
      end

      // hold time, counted over the held cycles up to the release
      for (int c = 0; c < COLLECTORS; c++) begin
        if (hold_release[c] || !hold_valid[c]) held_for[c] <= 0;
        else held_for[c] <= held_for[c] + 1;
      end

      // offers from R2
      for (int i = 0; i < ISSUE_W; i++) begin
        automatic bit reads_mrf = accept_pend[i] != '0;
        automatic bit behind = 0;
        for (int c = 0; c < COLLECTORS; c++) begin
          if (hold_valid[c] && hold_warp[c] == offer_inst[i].warp) behind = 1;
        end
        if (!offer[i]) continue;
        if (accept_collector[i]) wants++;
        offered <= offered + 1;
        if (!reads_mrf) begin
          direct_offered <= direct_offered + 1;
          if (accept[i]) direct_taken <= direct_taken + 1;
          if (behind) begin
            ordered_offered <= ordered_offered + 1;
            if (accept[i]) ordered_taken <= ordered_taken + 1;
          end
        end
      end
      taken <= taken + $countones(accept & accept_collector);
      refused <= refused + $countones(offer & ~accept & accept_collector);
      if ((offer & ~accept & accept_collector) != '0 && releasing > 0)
        refused_releasing <= refused_releasing + 1;
      if (wants > 1) two_offered <= two_offered + 1;
      allocations <= allocations + $countones(accept & accept_collector);
      if (held > 0) busy_cycles <= busy_cycles + 1;
      if (held == COLLECTORS) all_busy_cycles <= all_busy_cycles + 1;
      if (write_first && write_req != '0) write_first_cycles <= write_first_cycles + 1;
      if (any_blocked) blocked_cycles <= blocked_cycles + 1;
      foreach (phases[p]) phase_cycles[p] <= phase_cycles[p] + phases[p];
      foreach (binned[b]) hold_hist[b] <= hold_hist[b] + binned[b];
    end
  end

  function automatic void report();
    string line;
    line = $sformatf("probe: collectors allocations=%0d busy=%0d all_busy=%0d", allocations,
                     busy_cycles, all_busy_cycles);
    for (int p = 0; p < PHASES; p++) line = {line, $sformatf(" %s=%0d", PHASE_NAME[p], phase_cycles[p])};
    for (int b = 0; b < HOLD_BINS; b++) line = {line, $sformatf(" held%0d=%0d", b + 1, hold_hist[b])};
    line = {line, $sformatf(" held_more=%0d", hold_hist[HOLD_BINS])};
    $display("%s", line);
    $display("probe: offers offered=%0d taken=%0d refused=%0d refused_releasing=%0d two=%0d direct=%0d direct_taken=%0d ordered=%0d ordered_taken=%0d write_first=%0d read_blocked=%0d",
             offered, taken, refused, refused_releasing, two_offered, direct_offered, direct_taken,
             ordered_offered, ordered_taken, write_first_cycles, blocked_cycles);
  endfunction

endmodule

bind aby_mrf aby_tb_coll_probe #(
  .HOLDERS(HOLDERS),
  .SOURCES(SOURCES)
) u_tb_coll_probe (
  .clk             (clk),
  .rst_n           (rst_n),
  .offer           (operand.valid),
  .accept          (accept),
  .accept_collector(accept_collector),
  .accept_pend     (accept_pend),
  .offer_inst      (operand.inst),
  .hold_valid      (hold_valid),
  .hold_warp       (hold_warp),
  .hold_pend       (hold_pend),
  .ret_valid       (ret_valid),
  .ret_holder      (ret_holder),
  .eligible        (eligible),
  .hold_release    (hold_release),
  .hold_advance    (hold_advance),
  .req             (req),
  .req_blocked     (req_blocked),
  .read_grant      (read_grant),
  .older           (older),
  .write_grant     (write_grant),
  .write_req       (write_req),
  .write_first     (write_first),
  .any_blocked     (any_blocked)
);
