// L1 tags and MSHR file.
// Tags sit in flops, so the request stage looks up hit, merge and same-line
// state in the cycle a request arrives. Each MSHR owns one line read on
// ARID = MSHR number and, for a load, the way it reserved at allocation. An
// MSHR is released once its line is installed (or skipped) and its merged
// loads have been served.
module aby_l1d_mshr
  import aby_pkg::*;
#(
    parameter int unsigned ATOMIC_SLOTS = 4,
    localparam int unsigned SETS = L1_BYTES / (LINE_BYTES * L1_WAYS),
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = $clog2(L1_WAYS),
    localparam int unsigned MSHR_W = $clog2(L1_MSHRS),
    localparam int unsigned TARGETS = 4,
    localparam int unsigned TARGET_W = $clog2(TARGETS),
    localparam int unsigned FB_W = $clog2(L1_FILL_BUFFERS)
) (
    input logic clk,
    input logic rst_n,

    // Request lookup
    input  dmem_kind_e                   req_kind,
    input  logic       [LINE_ADDR_W-1:0] req_line,
    input  logic                         req_word_store,
    output logic                         req_hit,
    output logic       [      WAY_W-1:0] req_hit_way,
    output logic                         req_merge,
    output logic       [     MSHR_W-1:0] req_merge_mshr,
    output logic                         req_completing,
    output logic                         req_line_owned,
    output logic                         req_atomic_line,
    output logic                         free_found,
    output logic       [     MSHR_W-1:0] free_mshr,
    output logic                         victim_found,

    // Accepted requests
    input logic                   accept_alloc,
    input logic                   accept_merge,
    input logic                   accept_store,
    input logic                   accept_atomic,
    input logic                   invalidate_all,
    input logic                   ifill_accept,
    input logic [LINE_ADDR_W-1:0] ifill_line,

    // R beats
    input logic              r_beat,
    input logic [MSHR_W-1:0] r_mshr,
    input logic              r_last,
    input logic              r_error,
    input logic              r_load,
    input logic              r_direct,

    // Deferred direct beats
    input logic              direct_write,
    input logic              direct_last,
    input logic [MSHR_W-1:0] direct_mshr,
    input logic              r_fb_new,
    input logic [  FB_W-1:0] r_fb_free,

    // Fill buffer install
    input logic              install_skip,
    input logic              install_write,
    input logic              install_last_seg,
    input logic [MSHR_W-1:0] install_mshr,

    // Target serving
    output logic              serve_found,
    output logic [MSHR_W-1:0] serve_pick,
    input  logic              serve_claim,
    input  logic              served_valid,
    input  logic [MSHR_W-1:0] served_mshr,

    // Atomic sequences
    input logic              atomic_done,
    input logic [MSHR_W-1:0] atomic_done_mshr,
    input logic              atomic_read_again,
    input logic [MSHR_W-1:0] atomic_again_mshr,

    // Same-line searches for the write path and the atomics
    input  logic                                     wq_head_valid,
    input  logic [ LINE_ADDR_W-1:0]                  wq_head_line,
    output logic                                     wq_head_blocked,
    input  logic [ATOMIC_SLOTS-1:0][LINE_ADDR_W-1:0] atomic_line,
    output logic [ATOMIC_SLOTS-1:0]                  atomic_line_busy,

    // MSHR state
    output logic [L1_MSHRS-1:0]                  mshr_valid,
    output logic [L1_MSHRS-1:0][LINE_ADDR_W-1:0] mshr_line,
    output logic [L1_MSHRS-1:0]                  mshr_load,
    output logic [L1_MSHRS-1:0]                  mshr_atomic,
    output logic [L1_MSHRS-1:0]                  mshr_ifill,
    output logic [L1_MSHRS-1:0][      WAY_W-1:0] mshr_way,
    output logic [L1_MSHRS-1:0]                  mshr_no_install,
    output logic [L1_MSHRS-1:0][            1:0] mshr_beats,
    output logic [L1_MSHRS-1:0]                  mshr_complete,
    output logic [L1_MSHRS-1:0]                  mshr_installed,
    output logic [L1_MSHRS-1:0]                  mshr_err,
    output logic [L1_MSHRS-1:0]                  mshr_has_fb,
    output logic [L1_MSHRS-1:0][       FB_W-1:0] mshr_fb,
    output logic [L1_MSHRS-1:0][     TARGET_W:0] mshr_count,
    output logic [L1_MSHRS-1:0]                  mshr_free_now,

    // AR channel
    output logic                  arvalid,
    input  logic                  arready,
    output logic [  AXI_ID_W-1:0] arid,
    output logic [AXI_ADDR_W-1:0] araddr,
    output logic                  arlock
);

  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;

  typedef enum logic [1:0] {
    MSHR_LOAD,
    MSHR_ATOMIC,
    MSHR_IFILL
  } mshr_kind_e;

  // Tags
  logic [SETS-1:0][L1_WAYS-1:0] tag_valid;
  logic [SETS-1:0][L1_WAYS-1:0] way_reserved;
  logic [SETS-1:0][L1_WAYS-1:0][TAG_W-1:0] tag_value;
  logic [SETS-1:0][WAY_W-1:0] victim_pointer;

  // MSHR kind and progress
  mshr_kind_e [L1_MSHRS-1:0] mshr_kind;
  logic [L1_MSHRS-1:0] mshr_open;
  logic [L1_MSHRS-1:0] mshr_ar_pending;
  logic [L1_MSHRS-1:0] mshr_picked;
  logic [L1_MSHRS-1:0] mshr_served;

  logic [SET_W-1:0] req_set;
  logic [TAG_W-1:0] req_tag_bits;
  logic [L1_WAYS-1:0] req_hit_ways;
  logic [L1_MSHRS-1:0] req_match;
  logic [L1_MSHRS-1:0] req_load_match;
  logic [L1_MSHRS-1:0] req_merge_match;
  logic closing_line;
  logic [SET_W-1:0] direct_set;
  logic [WAY_W-1:0] victim_way;

  assign req_set = req_line[SET_W-1:0];
  assign req_tag_bits = req_line[LINE_ADDR_W-1:SET_W];
  assign closing_line = accept_store || accept_atomic;
  assign direct_set = mshr_line[direct_mshr][SET_W-1:0];

  // Lowest set bit as a one-hot vector, with a log-depth prefix OR
  function automatic logic [L1_MSHRS-1:0] first_mshr(logic [L1_MSHRS-1:0] bits);
    logic [L1_MSHRS-1:0] below;
    below = bits << 1;
    for (int span = 1; span < L1_MSHRS; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  // Number of a one-hot MSHR vector, an OR tree per bit
  function automatic logic [MSHR_W-1:0] mshr_number(logic [L1_MSHRS-1:0] onehot);
    logic [MSHR_W-1:0] number;
    for (int b = 0; b < MSHR_W; b++) begin
      logic [L1_MSHRS-1:0] select;
      for (int m = 0; m < L1_MSHRS; m++) begin
        select[m] = onehot[m] && (((m >> b) & 1) != 0);
      end
      number[b] = |select;
    end
    return number;
  endfunction

  always_comb begin
    for (int m = 0; m < L1_MSHRS; m++) begin
      mshr_load[m]   = (mshr_kind[m] == MSHR_LOAD);
      mshr_atomic[m] = (mshr_kind[m] == MSHR_ATOMIC);
      mshr_ifill[m]  = (mshr_kind[m] == MSHR_IFILL);
    end
  end

  // Tag lookup
  always_comb begin
    req_hit_way = '0;
    for (int w = 0; w < L1_WAYS; w++) begin
      req_hit_ways[w] = tag_valid[req_set][w] && (tag_value[req_set][w] == req_tag_bits);
    end
    for (int w = L1_WAYS - 1; w >= 0; w--) begin
      if (req_hit_ways[w]) begin
        req_hit_way = WAY_W'(w);
      end
    end
  end
  assign req_hit = |req_hit_ways;

  // MSHR search on the request line
  logic [L1_MSHRS-1:0] mshr_full;
  logic [L1_MSHRS-1:0] free_candidates;

  always_comb begin
    for (int m = 0; m < L1_MSHRS; m++) begin
      mshr_full[m] = (mshr_count[m] == (TARGET_W + 1)'(TARGETS));
      req_match[m] = mshr_valid[m] && (mshr_line[m] == req_line) && (mshr_kind[m] != MSHR_IFILL);
    end
  end

  assign req_load_match = req_match & mshr_load;
  assign req_merge_match = req_load_match & mshr_open & ~mshr_full;
  // A full MSHR still installs the line, so a second one would duplicate it
  assign req_line_owned = |(req_load_match & ~mshr_no_install);
  assign req_completing = |(req_load_match & (mshr_complete | (~mshr_open & ~mshr_no_install)));
  assign req_atomic_line = |(req_match & mshr_atomic);
  assign req_merge = |req_merge_match;
  assign req_merge_mshr = mshr_number(first_mshr(req_merge_match));

  // Free MSHR, lowest first. Atomics skip MSHR 0, because their exclusive
  // write reuses the read's ID and AWID 0 belongs to the stores.
  always_comb begin
    free_candidates = ~mshr_valid;
    if (req_kind == DMEM_ATOMIC) begin
      free_candidates[0] = 1'b0;
    end
  end
  assign free_found = |free_candidates;
  assign free_mshr  = mshr_number(first_mshr(free_candidates));

  // Victim: an invalid unreserved way, else round robin over unreserved ways
  always_comb begin
    logic [WAY_W-1:0] candidate;
    victim_found = 1'b0;
    victim_way   = '0;
    for (int i = L1_WAYS - 1; i >= 0; i--) begin
      candidate = victim_pointer[req_set] + WAY_W'(i);
      if (!way_reserved[req_set][candidate]) begin
        victim_found = 1'b1;
        victim_way   = candidate;
      end
    end
    for (int w = L1_WAYS - 1; w >= 0; w--) begin
      if (!way_reserved[req_set][w] && !tag_valid[req_set][w]) begin
        victim_way = WAY_W'(w);
      end
    end
  end

  // Loads ready to serve
  logic [L1_MSHRS-1:0] serve_candidates;

  assign serve_candidates = mshr_valid & mshr_load & mshr_complete & ~mshr_picked;
  assign serve_found = |serve_candidates;
  assign serve_pick = mshr_number(first_mshr(serve_candidates));

  // A write waits for every older read and atomic of its line
  logic [L1_MSHRS-1:0] head_match;

  always_comb begin
    for (int m = 0; m < L1_MSHRS; m++) begin
      head_match[m] = mshr_valid[m] && (mshr_kind[m] != MSHR_IFILL) && (mshr_line[m] == wq_head_line);
    end
    for (int s = 0; s < ATOMIC_SLOTS; s++) begin
      logic [L1_MSHRS-1:0] slot_match;
      for (int m = 0; m < L1_MSHRS; m++) begin
        slot_match[m] = mshr_valid[m] && mshr_load[m] && (mshr_line[m] == atomic_line[s]);
      end
      atomic_line_busy[s] = |slot_match;
    end
  end
  assign wq_head_blocked = wq_head_valid && (|head_match);

  // AR issue, lowest pending MSHR first
  logic ar_found;
  logic [MSHR_W-1:0] ar_mshr;
  logic ar_load;
  logic [L1_MSHRS-1:0] ar_candidates;

  always_comb begin
    for (int m = 0; m < L1_MSHRS; m++) begin
      ar_candidates[m] = 1'b0;
      if (mshr_valid[m] && mshr_ar_pending[m]) begin
        ar_candidates[m] = 1'b1;
      end
    end
  end
  assign ar_found = |ar_candidates;
  assign ar_mshr  = mshr_number(first_mshr(ar_candidates));
  assign ar_load = ar_found && (!arvalid || arready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arvalid <= 1'b0;
    end else if (ar_load) begin
      arvalid <= 1'b1;
    end else if (arready) begin
      arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      arid   <= AXI_ID_W'(ar_mshr);
      araddr <= {mshr_line[ar_mshr], {LINE_OFF_W{1'b0}}};
      arlock <= (mshr_kind[ar_mshr] == MSHR_ATOMIC);
    end
  end

  // Release
  always_comb begin
    for (int m = 0; m < L1_MSHRS; m++) begin
      mshr_free_now[m] = mshr_valid[m] && mshr_kind[m] == MSHR_LOAD && mshr_served[m] && mshr_installed[m];
    end
    if (atomic_done) begin
      mshr_free_now[atomic_done_mshr] = 1'b1;
    end
    if (r_beat && r_last && mshr_kind[r_mshr] == MSHR_IFILL) begin
      mshr_free_now[r_mshr] = 1'b1;
    end
  end

  // Ways released by freed load MSHRs, an OR tree of one-hot set and way vectors
  logic [SETS-1:0][L1_WAYS-1:0] way_released;

  always_comb begin
    logic [L1_MSHRS-1:0][SETS*L1_WAYS-1:0] term;
    for (int m = 0; m < L1_MSHRS; m++) begin
      term[m] = '0;
      if (mshr_free_now[m] && mshr_load[m]) begin
        term[m][{mshr_line[m][SET_W-1:0], mshr_way[m]}] = 1'b1;
      end
    end
    for (int span = L1_MSHRS / 2; span >= 1; span = span / 2) begin
      for (int i = 0; i < span; i++) begin
        term[i] = term[2*i] | term[2*i+1];
      end
    end
    way_released = term[0];
  end

  // Tag updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid <= '0;
      way_reserved <= '0;
      victim_pointer <= '0;
    end else begin
      if (accept_alloc) begin
        tag_valid[req_set][victim_way] <= 1'b0;
        way_reserved[req_set][victim_way] <= 1'b1;
        victim_pointer[req_set] <= victim_way + 1'b1;
      end
      if (accept_store && req_hit && !req_word_store) begin
        tag_valid[req_set][req_hit_way] <= 1'b0;
      end
      if (accept_atomic && req_hit) begin
        tag_valid[req_set][req_hit_way] <= 1'b0;
      end

      // Direct fills become valid with their last beat
      if (direct_write && direct_last && !mshr_no_install[direct_mshr] && !mshr_err[direct_mshr]
          && !(closing_line && req_line == mshr_line[direct_mshr])) begin
        tag_valid[direct_set][mshr_way[direct_mshr]] <= 1'b1;
      end
      if (install_write && install_last_seg && !mshr_no_install[install_mshr]
          && !(closing_line && req_line == mshr_line[install_mshr])) begin
        tag_valid[mshr_line[install_mshr][SET_W-1:0]][mshr_way[install_mshr]] <= 1'b1;
      end

      for (int set = 0; set < SETS; set++) begin
        for (int w = 0; w < L1_WAYS; w++) begin
          if (way_released[set][w]) begin
            way_reserved[set][w] <= 1'b0;
          end
        end
      end

      // Invalidation clears valid bits only, a fill may own a reserved way's data
      if (invalidate_all) begin
        tag_valid <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_alloc) begin
      tag_value[req_set][victim_way] <= req_tag_bits;
    end
  end

  // MSHR updates
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_valid <= '0;
      mshr_ar_pending <= '0;
      mshr_complete <= '0;
      mshr_picked <= '0;
      mshr_served <= '0;
      mshr_installed <= '0;
      mshr_has_fb <= '0;
      mshr_open <= '0;
      mshr_no_install <= '0;
      mshr_err <= '0;
      mshr_beats <= '0;
      mshr_count <= '0;
    end else begin
      // Allocation
      if (accept_alloc || accept_atomic || ifill_accept) begin
        mshr_valid[free_mshr] <= 1'b1;
        mshr_ar_pending[free_mshr] <= 1'b1;
        mshr_complete[free_mshr] <= 1'b0;
        mshr_picked[free_mshr] <= 1'b0;
        mshr_served[free_mshr] <= 1'b0;
        mshr_installed[free_mshr] <= 1'b0;
        mshr_has_fb[free_mshr] <= 1'b0;
        mshr_open[free_mshr] <= accept_alloc;
        mshr_no_install[free_mshr] <= !accept_alloc;
        mshr_err[free_mshr] <= 1'b0;
        mshr_beats[free_mshr] <= '0;
        mshr_count[free_mshr] <= (TARGET_W + 1)'(accept_alloc);
      end
      if (accept_merge) begin
        mshr_count[req_merge_mshr] <= mshr_count[req_merge_mshr] + 1'b1;
      end

      // A store or atomic closes every MSHR of its line
      if (closing_line) begin
        for (int m = 0; m < L1_MSHRS; m++) begin
          if (req_load_match[m]) begin
            mshr_no_install[m] <= 1'b1;
            mshr_open[m] <= 1'b0;
          end
        end
      end
      if (invalidate_all) begin
        for (int m = 0; m < L1_MSHRS; m++) begin
          if (mshr_kind[m] == MSHR_LOAD) begin
            mshr_no_install[m] <= 1'b1;
            mshr_open[m] <= 1'b0;
          end
        end
      end

      if (ar_load) begin
        mshr_ar_pending[ar_mshr] <= 1'b0;
      end
      if (atomic_read_again) begin
        mshr_ar_pending[atomic_again_mshr] <= 1'b1;
        mshr_beats[atomic_again_mshr] <= '0;
      end

      // Beats
      if (r_beat) begin
        mshr_beats[r_mshr] <= mshr_beats[r_mshr] + 1'b1;
        if (r_error) begin
          mshr_err[r_mshr] <= 1'b1;
        end
        if (r_last) begin
          mshr_beats[r_mshr] <= '0;
          mshr_open[r_mshr]  <= 1'b0;
          if (r_load && !r_direct) begin
            mshr_complete[r_mshr]  <= 1'b1;
            mshr_installed[r_mshr] <= 1'b0;
          end
        end
      end
      if (direct_write && direct_last) begin
        mshr_complete[direct_mshr]  <= 1'b1;
        mshr_installed[direct_mshr] <= 1'b1;
      end
      if (r_fb_new) begin
        mshr_has_fb[r_mshr] <= 1'b1;
        mshr_fb[r_mshr] <= r_fb_free;
      end

      if (install_skip || (install_write && install_last_seg)) begin
        mshr_installed[install_mshr] <= 1'b1;
      end
      if (serve_claim) begin
        mshr_picked[serve_pick] <= 1'b1;
      end
      if (served_valid) begin
        mshr_served[served_mshr] <= 1'b1;
      end

      for (int m = 0; m < L1_MSHRS; m++) begin
        if (mshr_free_now[m]) begin
          mshr_valid[m] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_alloc || accept_atomic || ifill_accept) begin
      mshr_line[free_mshr] <= ifill_accept ? ifill_line : req_line;
      mshr_way[free_mshr] <= victim_way;
      mshr_kind[free_mshr] <= ifill_accept ? MSHR_IFILL : (accept_atomic ? MSHR_ATOMIC : MSHR_LOAD);
    end
  end

endmodule
