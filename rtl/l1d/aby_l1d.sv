// L1 data cache and AXI4 master: write-through, no write allocation, MSHRs with merging.
// Requests are taken in order, one line a cycle, and a request that must wait
// for a same-line rule, a free MSHR or a free way holds the head. A miss
// reserves a way and reads the line on ARID = MSHR number. R beats go to one
// of four line fill buffers, or straight into the reserved way when none is
// free, and merged loads are served from there once the line is complete.
module aby_l1d
  import aby_pkg::*;
(
    input logic clk,
    input logic rst_n,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic m_axi_awlock,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [7:0] m_axi_arlen,
    output logic [2:0] m_axi_arsize,
    output logic [1:0] m_axi_arburst,
    output logic m_axi_arlock,
    output logic [3:0] m_axi_arcache,
    output logic [2:0] m_axi_arprot,
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [AXI_ID_W-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    aby_ctx_if.l1d ctx,
    aby_dmem_if.l1d dmem,
    aby_ifill_if.l1d ifill,
    aby_count_if.l1d count,
    aby_fault_if.src fault
);

  // Geometry
  localparam int unsigned SETS = L1_BYTES / (LINE_BYTES * L1_WAYS);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SET_W;
  localparam int unsigned WAY_W = $clog2(L1_WAYS);
  localparam int unsigned COLUMNS = L1_READ_BYTES / 4;
  localparam int unsigned SEGMENTS = LINE_WORDS / COLUMNS;
  localparam int unsigned SEG_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam int unsigned ROWS = SETS * L1_WAYS * SEGMENTS;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned WORD_W = $clog2(LINE_WORDS);
  localparam int unsigned BEAT_WORDS = AXI_DATA_W / 32;
  localparam int unsigned MSHR_W = $clog2(L1_MSHRS);
  localparam int unsigned TARGETS = 4;
  localparam int unsigned TARGET_W = $clog2(TARGETS);
  localparam int unsigned FILL_BUFFERS = 4;
  localparam int unsigned FB_W = $clog2(FILL_BUFFERS);
  localparam int unsigned HIT_DEPTH = 4;
  localparam int unsigned HIT_PTR_W = $clog2(HIT_DEPTH);

  // AXI constants
  localparam logic [7:0] AXI_LEN_LINE = 8'(AXI_BEATS_PER_LINE - 1);
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  typedef enum logic [1:0] {
    MSHR_LOAD,
    MSHR_ATOMIC,
    MSHR_IFILL
  } mshr_kind_e;

  // Load target as kept in the target RAM
  typedef struct packed {
    logic [DMEM_TAG_W-1:0] tag;
    mask_t mask;
    logic [THREADS-1:0][WORD_W-1:0] word;
  } target_t;

  // Read job of the data reader
  typedef struct packed {
    logic [DMEM_TAG_W-1:0] tag;
    mask_t mask;
    logic [THREADS-1:0][WORD_W-1:0] word;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic from_fb;
    logic [FB_W-1:0] fb;
    logic err;
    logic fill;
    logic [MSHR_W-1:0] mshr;
  } job_t;

  logic running;

  // Ports take nothing while reset is asserted or in the cycle it is released
  logic running_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end
  assign running = running_q && rst_n;

  // State

  // A store hit writing the data array this cycle
  logic store_hit_write_now;

  // Tags in flops
  logic [SETS-1:0][L1_WAYS-1:0] tag_valid;
  logic [SETS-1:0][L1_WAYS-1:0] way_reserved;
  logic [SETS-1:0][L1_WAYS-1:0][TAG_W-1:0] tag_value;
  logic [SETS-1:0][WAY_W-1:0] victim_pointer;

  // MSHR file
  logic [L1_MSHRS-1:0] mshr_valid;
  logic [L1_MSHRS-1:0][LINE_ADDR_W-1:0] mshr_line;
  mshr_kind_e [L1_MSHRS-1:0] mshr_kind;
  logic [L1_MSHRS-1:0][WAY_W-1:0] mshr_way;
  logic [L1_MSHRS-1:0] mshr_no_install;
  logic [L1_MSHRS-1:0] mshr_open;
  logic [L1_MSHRS-1:0] mshr_ar_pending;
  logic [L1_MSHRS-1:0][1:0] mshr_beats;
  logic [L1_MSHRS-1:0] mshr_complete;
  logic [L1_MSHRS-1:0] mshr_err;
  logic [L1_MSHRS-1:0] mshr_has_fb;
  logic [L1_MSHRS-1:0][FB_W-1:0] mshr_fb;
  logic [L1_MSHRS-1:0][TARGET_W:0] mshr_count;
  logic [L1_MSHRS-1:0] mshr_picked;
  logic [L1_MSHRS-1:0] mshr_served;
  logic [L1_MSHRS-1:0] mshr_installed;

  // Fill buffers
  logic [FILL_BUFFERS-1:0] fb_busy;
  logic [FILL_BUFFERS-1:0][MSHR_W-1:0] fb_owner;
  logic [FILL_BUFFERS-1:0][LINE_WORDS-1:0][31:0] fb_data;

  // Request decode
  logic [SET_W-1:0] req_set;
  logic [TAG_W-1:0] req_tag_bits;
  logic [L1_WAYS-1:0] req_hit_ways;
  logic req_hit;
  logic [WAY_W-1:0] req_hit_way;
  logic [L1_MSHRS-1:0] req_match;
  logic [L1_MSHRS-1:0] req_load_match;
  logic [L1_MSHRS-1:0] req_merge_match;
  logic req_merge;
  logic [MSHR_W-1:0] req_merge_mshr;
  logic req_completing;
  logic req_line_owned;
  logic req_atomic_line;
  logic req_write_pending;
  logic [LINE_ADDR_W-1:0] wq_query_line;
  logic free_found;
  logic [MSHR_W-1:0] free_mshr;
  logic victim_found;
  logic [WAY_W-1:0] victim_way;
  logic [THREADS-1:0][WORD_W-1:0] req_word;
  logic req_word_store;

  assign req_set = dmem.req_line[SET_W-1:0];
  assign req_tag_bits = dmem.req_line[LINE_ADDR_W-1:SET_W];
  assign wq_query_line = dmem.req_line;
  assign req_word_store = (dmem.req_op == LSU_SW);

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      req_word[l] = dmem.req_offset[l][LINE_OFF_W-1:2];
    end
  end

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
  always_comb begin
    req_merge_mshr  = '0;
    req_completing  = 1'b0;
    req_line_owned  = 1'b0;
    req_atomic_line = 1'b0;
    for (int m = 0; m < L1_MSHRS; m++) begin
      req_match[m] = mshr_valid[m] && (mshr_line[m] == dmem.req_line) && (mshr_kind[m] != MSHR_IFILL);
      req_load_match[m] = req_match[m] && (mshr_kind[m] == MSHR_LOAD);
      req_merge_match[m] = req_load_match[m] && mshr_open[m] && (mshr_count[m] != (TARGET_W + 1)'(TARGETS));
      if (req_load_match[m] && mshr_complete[m]) begin
        req_completing = 1'b1;
      end
      if (req_load_match[m] && !mshr_open[m] && !mshr_no_install[m]) begin
        req_completing = 1'b1;
      end
      // A full MSHR still installs the line, so a second one would duplicate it
      if (req_load_match[m] && !mshr_no_install[m]) begin
        req_line_owned = 1'b1;
      end
      if (req_match[m] && (mshr_kind[m] == MSHR_ATOMIC)) begin
        req_atomic_line = 1'b1;
      end
    end
    for (int m = L1_MSHRS - 1; m >= 0; m--) begin
      if (req_merge_match[m]) begin
        req_merge_mshr = MSHR_W'(m);
      end
    end
  end
  assign req_merge = |req_merge_match;

  // Free MSHR, lowest first. Atomics skip MSHR 0, because their exclusive
  // write reuses the read's ID and AWID 0 belongs to the stores.
  always_comb begin
    free_found = 1'b0;
    free_mshr  = '0;
    for (int m = L1_MSHRS - 1; m >= 0; m--) begin
      if (!mshr_valid[m] && (m != 0 || dmem.req_kind != DMEM_ATOMIC)) begin
        free_found = 1'b1;
        free_mshr  = MSHR_W'(m);
      end
    end
  end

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

  // Store line image, highest lane last so it wins
  logic [LINE_WORDS-1:0][31:0] store_data;
  logic [LINE_BYTES-1:0] store_strobe;
  logic [LINE_WORDS-1:0] store_words;

  always_comb begin
    store_data   = '0;
    store_strobe = '0;
    for (int l = 0; l < THREADS; l++) begin
      if (dmem.req_mask[l]) begin
        for (int k = 0; k < 4; k++) begin
          automatic logic [LINE_OFF_W-1:0] byte_pos = dmem.req_offset[l] + LINE_OFF_W'(k);
          if ((k == 0) || (k == 1 && dmem.req_op != LSU_SB) || (k >= 2 && dmem.req_op == LSU_SW)) begin
            store_strobe[byte_pos] = 1'b1;
            store_data[byte_pos[LINE_OFF_W-1:2]][byte_pos[1:0]*8+:8] = dmem.req_data[l][k*8+:8];
          end
        end
      end
    end
    for (int w = 0; w < LINE_WORDS; w++) begin
      store_words[w] = |store_strobe[w*4+:4];
    end
  end

  // Accept decision
  logic wq_full;
  logic wq_query_hit;
  logic wq_pending;
  logic atomic_idle;
  logic atomic_busy;
  logic atomic_write_pending;
  logic [LINE_ADDR_W-1:0] atomic_line;
  logic [MSHR_W-1:0] atomic_mshr;
  logic hit_full;
  logic reader_busy;
  logic target_port_busy;
  logic fence_resp_pending;
  logic array_store_free;
  logic [SEG_W-1:0] store_seg;
  logic store_last_seg;

  logic accept;
  logic accept_load_hit;
  logic accept_merge;
  logic accept_alloc;
  logic accept_store;
  logic accept_atomic;
  logic accept_fence;
  logic store_hit_write;
  logic req_can_go;

  assign req_write_pending = wq_query_hit || req_atomic_line;
  assign store_last_seg = (SEGMENTS == 1) || (store_seg == SEG_W'(SEGMENTS - 1));

  always_comb begin
    req_can_go = 1'b0;
    store_hit_write = 1'b0;
    if (running && dmem.req_valid) begin
      unique case (dmem.req_kind)
        DMEM_LOAD: begin
          if (req_hit) begin
            req_can_go = !hit_full;
          end else if (req_merge) begin
            req_can_go = !target_port_busy;
          end else begin
            req_can_go = !req_completing && !req_line_owned && !req_write_pending && free_found && victim_found
                && !target_port_busy && !reader_busy;
          end
        end
        DMEM_STORE: begin
          store_hit_write = req_hit && req_word_store;
          req_can_go = !wq_full && !req_completing && !(req_hit && reader_busy)
              && (!store_hit_write || store_last_seg) && array_store_free;
        end
        DMEM_ATOMIC: begin
          req_can_go = atomic_idle && free_found && !req_write_pending;
        end
        default: begin
          req_can_go = !wq_pending && !atomic_busy && !fence_resp_pending;
        end
      endcase
    end
  end

  assign accept = req_can_go;
  assign dmem.req_ready = accept;
  assign accept_load_hit = accept && (dmem.req_kind == DMEM_LOAD) && req_hit;
  assign accept_merge = accept && (dmem.req_kind == DMEM_LOAD) && !req_hit && req_merge;
  assign accept_alloc = accept && (dmem.req_kind == DMEM_LOAD) && !req_hit && !req_merge;
  assign accept_store = accept && (dmem.req_kind == DMEM_STORE);
  assign accept_atomic = accept && (dmem.req_kind == DMEM_ATOMIC);
  assign accept_fence = accept && (dmem.req_kind == DMEM_FENCE);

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

  // Miss and hit reports
  assign dmem.miss_valid = accept_merge || accept_alloc || accept_atomic;
  assign dmem.miss_tag = dmem.req_tag;
  assign count.l1_hits = 3'(accept && req_hit && (dmem.req_kind == DMEM_LOAD || dmem.req_kind == DMEM_STORE));
  assign count.l1_misses = 3'(accept && (dmem.req_kind == DMEM_ATOMIC
      || (!req_hit && (dmem.req_kind == DMEM_LOAD || dmem.req_kind == DMEM_STORE))));

  // Target RAM
  logic target_en;
  logic target_we;
  logic [MSHR_W+TARGET_W-1:0] target_addr;
  target_t target_wdata;
  target_t target_rdata;
  logic serve_read;
  logic [MSHR_W-1:0] serve_mshr;
  logic [TARGET_W-1:0] serve_index;

  assign target_port_busy = serve_read;
  assign target_en = serve_read || accept_merge || accept_alloc;
  assign target_we = !serve_read;
  assign target_wdata = '{tag: dmem.req_tag, mask: dmem.req_mask, word: req_word};

  always_comb begin
    if (serve_read) begin
      target_addr = {serve_mshr, serve_index};
    end else if (accept_merge) begin
      target_addr = {req_merge_mshr, mshr_count[req_merge_mshr][TARGET_W-1:0]};
    end else begin
      target_addr = {free_mshr, TARGET_W'(0)};
    end
  end

  aby_sram_1p #(
      .WIDTH($bits(target_t)),
      .DEPTH(L1_MSHRS * TARGETS)
  ) u_targets (
      .clk  (clk),
      .en   (target_en),
      .we   (target_we),
      .addr (target_addr),
      .wdata(target_wdata),
      .rdata(target_rdata)
  );

  // AR issue, lowest pending MSHR first
  logic ar_found;
  logic [MSHR_W-1:0] ar_mshr;
  logic ar_load;
  logic ifill_accept;

  always_comb begin
    ar_found = 1'b0;
    ar_mshr  = '0;
    for (int m = L1_MSHRS - 1; m >= 0; m--) begin
      if (mshr_valid[m] && mshr_ar_pending[m]) begin
        ar_found = 1'b1;
        ar_mshr  = MSHR_W'(m);
      end
    end
  end
  assign ar_load = ar_found && (!m_axi_arvalid || m_axi_arready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      m_axi_arid   <= AXI_ID_W'(ar_mshr);
      m_axi_araddr <= {mshr_line[ar_mshr], {LINE_OFF_W{1'b0}}};
      m_axi_arlock <= (mshr_kind[ar_mshr] == MSHR_ATOMIC);
    end
  end

  assign m_axi_arlen   = AXI_LEN_LINE;
  assign m_axi_arsize  = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot  = 3'b000;

  // R beats
  logic r_beat;
  logic [MSHR_W-1:0] r_mshr;
  logic [1:0] r_index;
  logic r_last_beat;
  logic r_error;
  logic r_load;
  logic r_fb_new;
  logic [FB_W-1:0] r_fb_free;
  logic r_fb_found;
  logic r_to_fb;
  logic [FB_W-1:0] r_fb;
  logic r_direct;
  logic [SET_W-1:0] r_set;


  // IDs above the MSHR count never occur, and the checker watches for them
  /* verilator lint_off UNUSEDSIGNAL */
  logic rid_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rid_unused = ^m_axi_rid;
  assign r_beat = m_axi_rvalid && m_axi_rready;
  assign r_mshr = m_axi_rid[MSHR_W-1:0];
  assign r_index = mshr_beats[r_mshr];
  assign r_last_beat = m_axi_rlast;
  assign r_error = m_axi_rresp[1];
  assign r_load = r_beat && (mshr_kind[r_mshr] == MSHR_LOAD);
  assign r_set = mshr_line[r_mshr][SET_W-1:0];

  always_comb begin
    r_fb_found = 1'b0;
    r_fb_free  = '0;
    for (int f = FILL_BUFFERS - 1; f >= 0; f--) begin
      if (!fb_busy[f]) begin
        r_fb_found = 1'b1;
        r_fb_free  = FB_W'(f);
      end
    end
  end

  assign r_fb_new = r_load && (r_index == 2'd0) && r_fb_found;
  assign r_to_fb = r_load && (mshr_has_fb[r_mshr] || r_fb_new);
  assign r_fb = mshr_has_fb[r_mshr] ? mshr_fb[r_mshr] : r_fb_free;
  assign r_direct = r_load && !r_to_fb;

  // Instruction fills pass through, fetch takes every beat
  assign ifill.resp_valid = r_beat && (mshr_kind[r_mshr] == MSHR_IFILL);
  assign ifill.resp_beat = r_index;
  assign ifill.resp_data = m_axi_rdata;
  assign ifill.resp_last = r_last_beat;
  assign ifill.resp_err = r_error;

  // Fill buffer install
  logic install_found;
  logic [FB_W-1:0] install_fb;
  logic [MSHR_W-1:0] install_mshr;
  logic [SEG_W-1:0] install_seg;
  logic install_last_seg;
  logic install_write;
  logic install_skip;

  // A multi-segment install keeps its fill buffer until the last segment
  logic [FB_W-1:0] install_fb_held;

  always_comb begin
    install_found = 1'b0;
    install_fb = '0;
    for (int f = FILL_BUFFERS - 1; f >= 0; f--) begin
      if (fb_busy[f] && mshr_complete[fb_owner[f]] && !mshr_installed[fb_owner[f]]) begin
        install_found = 1'b1;
        install_fb = FB_W'(f);
      end
    end
    if (install_seg != '0) begin
      install_found = 1'b1;
      install_fb = install_fb_held;
    end
  end

  always_ff @(posedge clk) begin
    if (install_write && install_seg == '0) begin
      install_fb_held <= install_fb;
    end
  end

  assign install_mshr = fb_owner[install_fb];
  assign install_last_seg = (SEGMENTS == 1) || (install_seg == SEG_W'(SEGMENTS - 1));
  assign install_skip = install_found && (mshr_no_install[install_mshr] || mshr_err[install_mshr]);
  assign install_write = install_found && !install_skip && !r_direct && !store_hit_write_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_seg <= '0;
    end else if (install_skip) begin
      install_seg <= '0;
    end else if (install_write) begin
      install_seg <= install_last_seg ? '0 : install_seg + 1'b1;
    end
  end

  // Target serving: one target read from the RAM, then one reader job
  typedef enum logic [1:0] {
    SERVE_IDLE,
    SERVE_READ,
    SERVE_PRESENT
  } serve_e;
  serve_e serve_state;
  logic serve_found;
  logic [MSHR_W-1:0] serve_pick;
  logic serve_job_valid;
  job_t serve_job;
  logic serve_job_taken;
  logic serve_job_last;

  always_comb begin
    serve_found = 1'b0;
    serve_pick  = '0;
    for (int m = L1_MSHRS - 1; m >= 0; m--) begin
      if (mshr_valid[m] && mshr_kind[m] == MSHR_LOAD && mshr_complete[m] && !mshr_picked[m]) begin
        serve_found = 1'b1;
        serve_pick  = MSHR_W'(m);
      end
    end
  end

  assign serve_read = (serve_state == SERVE_READ);
  assign serve_job_valid = (serve_state == SERVE_PRESENT);
  assign serve_job_last = ((TARGET_W + 1)'(serve_index) == mshr_count[serve_mshr] - 1'b1);

  always_comb begin
    serve_job.tag = target_rdata.tag;
    serve_job.mask = target_rdata.mask;
    serve_job.word = target_rdata.word;
    serve_job.set = mshr_line[serve_mshr][SET_W-1:0];
    serve_job.way = mshr_way[serve_mshr];
    serve_job.from_fb = mshr_has_fb[serve_mshr];
    serve_job.fb = mshr_fb[serve_mshr];
    serve_job.err = mshr_err[serve_mshr];
    serve_job.fill = serve_job_last;
    serve_job.mshr = serve_mshr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      serve_state <= SERVE_IDLE;
      serve_mshr  <= '0;
      serve_index <= '0;
    end else begin
      unique case (serve_state)
        SERVE_IDLE: begin
          if (serve_found) begin
            serve_state <= SERVE_READ;
            serve_mshr  <= serve_pick;
            serve_index <= '0;
          end
        end
        SERVE_READ: begin
          serve_state <= SERVE_PRESENT;
        end
        SERVE_PRESENT: begin
          if (serve_job_taken) begin
            if (serve_job_last) begin
              serve_state <= SERVE_IDLE;
            end else begin
              serve_state <= SERVE_READ;
              serve_index <= serve_index + 1'b1;
            end
          end
        end
        default: serve_state <= SERVE_IDLE;
      endcase
    end
  end

  // Hit queue
  job_t [HIT_DEPTH-1:0] hit_job;
  logic [HIT_DEPTH-1:0] hit_valid;
  logic [HIT_PTR_W-1:0] hit_head;
  logic [HIT_PTR_W-1:0] hit_tail;
  logic hit_pop;
  job_t hit_new;

  assign hit_full = hit_valid[hit_tail];

  always_comb begin
    hit_new.tag = dmem.req_tag;
    hit_new.mask = dmem.req_mask;
    hit_new.word = req_word;
    hit_new.set = req_set;
    hit_new.way = req_hit_way;
    hit_new.from_fb = 1'b0;
    hit_new.fb = '0;
    hit_new.err = 1'b0;
    hit_new.fill = 1'b0;
    hit_new.mshr = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit_valid <= '0;
      hit_head  <= '0;
      hit_tail  <= '0;
    end else begin
      if (accept_load_hit) begin
        hit_valid[hit_tail] <= 1'b1;
        hit_tail <= hit_tail + 1'b1;
      end
      if (hit_pop) begin
        hit_valid[hit_head] <= 1'b0;
        hit_head <= hit_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_load_hit) begin
      hit_job[hit_tail] <= hit_new;
    end
  end

  // Data reader: array or fill buffer, then lane word select
  logic issue_valid;
  job_t issue_job;
  logic issue_from_serve;
  logic [SEG_W-1:0] issue_seg;
  logic issue_last_seg;
  logic issue_read;
  logic issue_done;
  logic capture_valid;
  job_t capture_job;
  logic [SEG_W-1:0] capture_seg;
  logic capture_last;
  logic [LINE_WORDS-1:0][31:0] capture_line;
  logic [LINE_WORDS-1:0][31:0] gather_line;
  logic held_valid;
  job_t held_job;
  logic [LINE_WORDS-1:0][31:0] held_line;
  logic reader_free_next;
  logic resp_free;
  logic resp_take_reader;
  logic [COLUMNS-1:0][31:0] array_rdata;

  // A hit job part way through its segments keeps the reader, because a serve
  // job taking over would inherit the hit's earlier segments
  logic issue_hit_active;

  assign issue_from_serve = serve_job_valid && !issue_hit_active;
  assign issue_valid = serve_job_valid || hit_valid[hit_head];
  assign issue_job = issue_from_serve ? serve_job : hit_job[hit_head];
  assign issue_last_seg = (SEGMENTS == 1) || (issue_seg == SEG_W'(SEGMENTS - 1)) || issue_job.from_fb;

  // A new job starts only when its line will have a place to land
  assign reader_free_next = !held_valid && !(capture_valid && capture_last && !resp_take_reader);
  assign issue_read = issue_valid && !issue_job.from_fb && !r_direct && !store_hit_write_now
      && !install_write && (issue_seg != '0 || reader_free_next);
  assign issue_done = issue_valid && (issue_job.from_fb ? reader_free_next : (issue_read && issue_last_seg));
  assign serve_job_taken = issue_from_serve && issue_done;
  assign hit_pop = !issue_from_serve && issue_done;
  // Hit jobs still waiting to read the array hold off stores and new fills
  assign reader_busy = |hit_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_seg <= '0;
      issue_hit_active <= 1'b0;
      capture_valid <= 1'b0;
    end else begin
      if (issue_done) begin
        issue_seg <= '0;
        issue_hit_active <= 1'b0;
      end else if (issue_read) begin
        issue_seg <= issue_seg + 1'b1;
        issue_hit_active <= !issue_from_serve;
      end
      capture_valid <= issue_read || (issue_done && issue_job.from_fb);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_read || issue_done) begin
      capture_job  <= issue_job;
      capture_seg  <= issue_seg;
      capture_last <= issue_last_seg;
    end
  end

  // Assemble the line: earlier segments from the held copy, the last from the array
  always_comb begin
    gather_line = capture_line;
    if (capture_job.from_fb) begin
      gather_line = fb_data[capture_job.fb];
    end else begin
      for (int c = 0; c < COLUMNS; c++) begin
        gather_line[int'(capture_seg)*COLUMNS+c] = array_rdata[c];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid) begin
      capture_line <= gather_line;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= 1'b0;
    end else if (held_valid && resp_take_reader) begin
      held_valid <= 1'b0;
    end else if (capture_valid && capture_last && !resp_take_reader) begin
      held_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_valid && capture_last && !held_valid) begin
      held_job  <= capture_job;
      held_line <= gather_line;
    end
  end

  // Response register
  logic reader_out_valid;
  // The output only needs the tag, lanes, words and flags of the job
  /* verilator lint_off UNUSEDSIGNAL */
  job_t reader_out_job;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LINE_WORDS-1:0][31:0] reader_out_line;
  logic fence_resp_take;
  logic atomic_resp_valid;
  logic [DMEM_TAG_W-1:0] atomic_resp_tag;
  mask_t atomic_resp_mask;
  warp_data_t atomic_resp_data;
  logic atomic_resp_err;
  logic atomic_resp_take;
  logic [DMEM_TAG_W-1:0] fence_tag;
  logic served_valid;
  logic [MSHR_W-1:0] served_mshr;

  assign reader_out_valid = held_valid || (capture_valid && capture_last);
  assign reader_out_job = held_valid ? held_job : capture_job;
  assign reader_out_line = held_valid ? held_line : gather_line;
  assign resp_free = !dmem.resp_valid || dmem.resp_ready;
  assign fence_resp_take = resp_free && fence_resp_pending;
  assign atomic_resp_take = resp_free && !fence_resp_pending && atomic_resp_valid;
  assign resp_take_reader = resp_free && !fence_resp_pending && !atomic_resp_valid && reader_out_valid;
  assign served_valid = resp_take_reader && reader_out_job.fill;
  assign served_mshr = reader_out_job.mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dmem.resp_valid <= 1'b0;
    end else if (fence_resp_take || atomic_resp_take || resp_take_reader) begin
      dmem.resp_valid <= 1'b1;
    end else if (dmem.resp_ready) begin
      dmem.resp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fence_resp_take) begin
      dmem.resp_tag  <= fence_tag;
      dmem.resp_mask <= '0;
      dmem.resp_err  <= 1'b0;
    end else if (atomic_resp_take) begin
      dmem.resp_tag  <= atomic_resp_tag;
      dmem.resp_mask <= atomic_resp_mask;
      dmem.resp_data <= atomic_resp_data;
      dmem.resp_err  <= atomic_resp_err;
    end else if (resp_take_reader) begin
      dmem.resp_tag  <= reader_out_job.tag;
      dmem.resp_mask <= reader_out_job.mask;
      dmem.resp_err  <= reader_out_job.err;
      for (int l = 0; l < THREADS; l++) begin
        dmem.resp_data[l] <= reader_out_line[reader_out_job.word[l]];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_resp_pending <= 1'b0;
    end else if (accept_fence) begin
      fence_resp_pending <= 1'b1;
    end else if (fence_resp_take) begin
      fence_resp_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (accept_fence) begin
      fence_tag <= dmem.req_tag;
    end
  end

  // A beat that would go straight into a way takes the array port, so it is
  // held off every other cycle while fills or reads wait for the array.
  // Fill buffer beats and other IDs are never held off.
  logic r_would_direct;
  logic array_wanted;
  logic yield_turn;

  assign r_would_direct = m_axi_rvalid && (mshr_kind[r_mshr] == MSHR_LOAD) && !mshr_has_fb[r_mshr]
      && !((r_index == 2'd0) && r_fb_found);
  assign array_wanted = (install_found && !install_skip) || (issue_valid && !issue_job.from_fb);
  assign m_axi_rready = running && !(r_would_direct && array_wanted && yield_turn);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      yield_turn <= 1'b0;
    end else if (r_would_direct && array_wanted) begin
      yield_turn <= !yield_turn;
    end
  end

  // Data array port
  logic [COLUMNS-1:0] array_en;
  logic array_we;
  logic [ROW_W-1:0] array_row;
  logic [COLUMNS-1:0][31:0] array_wdata;

  function automatic logic [ROW_W-1:0] row_of(logic [SET_W-1:0] set, logic [WAY_W-1:0] way,
                                              logic [SEG_W-1:0] seg);
    if (SEGMENTS > 1) begin
      return ROW_W'({set, way, seg});
    end else begin
      return ROW_W'({set, way});
    end
  endfunction

  assign array_store_free = !r_direct;
  assign store_hit_write_now = running && dmem.req_valid && (dmem.req_kind == DMEM_STORE) && store_hit_write
      && array_store_free && !wq_full && !req_completing && !reader_busy;

  always_comb begin
    array_en = '0;
    array_we = 1'b0;
    array_row = '0;
    array_wdata = '0;
    if (r_direct) begin
      // One R beat into the reserved way
      array_we  = 1'b1;
      array_row = row_of(r_set, mshr_way[r_mshr], SEG_W'((int'(r_index) * BEAT_WORDS) / COLUMNS));
      for (int c = 0; c < COLUMNS; c++) begin
        if (c / BEAT_WORDS == (int'(r_index) * BEAT_WORDS % COLUMNS) / BEAT_WORDS) begin
          array_en[c] = 1'b1;
          array_wdata[c] = m_axi_rdata[(c%BEAT_WORDS)*32+:32];
        end
      end
    end else if (store_hit_write_now) begin
      array_we  = 1'b1;
      array_row = row_of(req_set, req_hit_way, store_seg);
      for (int c = 0; c < COLUMNS; c++) begin
        array_en[c] = store_words[int'(store_seg)*COLUMNS+c];
        array_wdata[c] = store_data[int'(store_seg)*COLUMNS+c];
      end
    end else if (install_write) begin
      array_we  = 1'b1;
      array_row = row_of(mshr_line[install_mshr][SET_W-1:0], mshr_way[install_mshr], install_seg);
      array_en  = '1;
      for (int c = 0; c < COLUMNS; c++) begin
        array_wdata[c] = fb_data[install_fb][int'(install_seg)*COLUMNS+c];
      end
    end else if (issue_read) begin
      array_row = row_of(issue_job.set, issue_job.way, issue_seg);
      array_en  = '1;
    end
  end

  aby_l1d_data #(
      .COLUMNS(COLUMNS),
      .ROWS   (ROWS)
  ) u_data (
      .clk  (clk),
      .en   (array_en),
      .we   (array_we),
      .row  (array_row),
      .wdata(array_wdata),
      .rdata(array_rdata)
  );

  // Tag, MSHR and fill buffer updates
  logic invalidate_all;
  logic closing_line;
  logic atomic_read_again;
  logic atomic_done;
  logic [L1_MSHRS-1:0] mshr_free_now;

  assign invalidate_all = accept_fence || ctx.kernel_start;
  assign closing_line = accept_store || accept_atomic;
  assign ifill_accept = running && ifill.req_valid && free_found && !accept_alloc && !accept_atomic;
  assign ifill.req_ready = ifill_accept;

  always_comb begin
    for (int m = 0; m < L1_MSHRS; m++) begin
      mshr_free_now[m] = mshr_valid[m] && mshr_kind[m] == MSHR_LOAD && mshr_served[m] && mshr_installed[m];
    end
    if (atomic_done) begin
      mshr_free_now[atomic_mshr] = 1'b1;
    end
    if (r_beat && r_last_beat && mshr_kind[r_mshr] == MSHR_IFILL) begin
      mshr_free_now[r_mshr] = 1'b1;
    end
  end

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
      if (r_direct && r_last_beat && !mshr_no_install[r_mshr] && !mshr_err[r_mshr] && !r_error
          && !(closing_line && dmem.req_line == mshr_line[r_mshr])) begin
        tag_valid[r_set][mshr_way[r_mshr]] <= 1'b1;
      end
      if (install_write && install_last_seg && !mshr_no_install[install_mshr]
          && !(closing_line && dmem.req_line == mshr_line[install_mshr])) begin
        tag_valid[mshr_line[install_mshr][SET_W-1:0]][mshr_way[install_mshr]] <= 1'b1;
      end

      for (int m = 0; m < L1_MSHRS; m++) begin
        if (mshr_free_now[m] && mshr_kind[m] == MSHR_LOAD) begin
          way_reserved[mshr_line[m][SET_W-1:0]][mshr_way[m]] <= 1'b0;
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
      fb_busy <= '0;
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
      if (accept_store || accept_atomic) begin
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
        mshr_ar_pending[atomic_mshr] <= 1'b1;
        mshr_beats[atomic_mshr] <= '0;
      end

      // Beats
      if (r_beat) begin
        mshr_beats[r_mshr] <= r_index + 1'b1;
        if (r_error) begin
          mshr_err[r_mshr] <= 1'b1;
        end
        if (r_last_beat) begin
          mshr_beats[r_mshr] <= '0;
          mshr_open[r_mshr]  <= 1'b0;
          if (r_load) begin
            mshr_complete[r_mshr]  <= 1'b1;
            mshr_installed[r_mshr] <= r_direct;
          end
        end
      end
      if (r_fb_new) begin
        mshr_has_fb[r_mshr] <= 1'b1;
        mshr_fb[r_mshr] <= r_fb_free;
        fb_busy[r_fb_free] <= 1'b1;
      end

      if (install_skip || (install_write && install_last_seg)) begin
        mshr_installed[install_mshr] <= 1'b1;
      end
      if (serve_state == SERVE_IDLE && serve_found) begin
        mshr_picked[serve_pick] <= 1'b1;
      end
      if (served_valid) begin
        mshr_served[served_mshr] <= 1'b1;
      end

      // Release
      for (int m = 0; m < L1_MSHRS; m++) begin
        if (mshr_free_now[m]) begin
          mshr_valid[m] <= 1'b0;
          if (mshr_has_fb[m]) begin
            fb_busy[mshr_fb[m]] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_alloc || accept_atomic || ifill_accept) begin
      mshr_line[free_mshr] <= ifill_accept ? ifill.req_line : dmem.req_line;
      mshr_way[free_mshr] <= victim_way;
      mshr_kind[free_mshr] <= ifill_accept ? MSHR_IFILL : (accept_atomic ? MSHR_ATOMIC : MSHR_LOAD);
    end
    if (r_fb_new) begin
      fb_owner[r_fb_free] <= r_mshr;
    end
    if (r_to_fb) begin
      fb_data[r_fb][r_index*BEAT_WORDS+:BEAT_WORDS] <= m_axi_rdata;
    end
  end

  // Write path and atomics
  logic wq_head_valid;
  logic [LINE_ADDR_W-1:0] wq_head_line;
  logic wq_head_blocked;
  logic atomic_write_valid;
  logic [LINE_WORDS-1:0][31:0] atomic_write_data;
  logic [LINE_BYTES-1:0] atomic_write_strobe;
  logic atomic_write_sent;
  logic atomic_b_valid;
  logic [1:0] atomic_b_resp;
  logic store_error;
  logic atomic_line_busy;

  // A write waits for every older read and atomic of its line
  always_comb begin
    wq_head_blocked  = 1'b0;
    atomic_line_busy = 1'b0;
    for (int m = 0; m < L1_MSHRS; m++) begin
      if (wq_head_valid && mshr_valid[m] && mshr_kind[m] != MSHR_IFILL && mshr_line[m] == wq_head_line) begin
        wq_head_blocked = 1'b1;
      end
      if (mshr_valid[m] && mshr_kind[m] == MSHR_LOAD && mshr_line[m] == atomic_line) begin
        atomic_line_busy = 1'b1;
      end
    end
  end

  aby_l1d_wq u_wq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (accept_store),
      .push_line     (dmem.req_line),
      .push_data     (store_data),
      .push_strobe   (store_strobe),
      .full          (wq_full),
      .query_line    (wq_query_line),
      .query_hit     (wq_query_hit),
      .pending       (wq_pending),
      .head_valid    (wq_head_valid),
      .head_line     (wq_head_line),
      .head_blocked  (wq_head_blocked),
      .atomic_valid  (atomic_write_valid),
      .atomic_id     (AXI_ID_W'(atomic_mshr)),
      .atomic_line   (atomic_line),
      .atomic_data   (atomic_write_data),
      .atomic_strobe (atomic_write_strobe),
      .atomic_sent   (atomic_write_sent),
      .atomic_b_valid(atomic_b_valid),
      .atomic_b_resp (atomic_b_resp),
      .store_error   (store_error),
      .awvalid       (m_axi_awvalid),
      .awready       (m_axi_awready),
      .awid          (m_axi_awid),
      .awaddr        (m_axi_awaddr),
      .awlock        (m_axi_awlock),
      .wvalid        (m_axi_wvalid),
      .wready        (m_axi_wready),
      .wdata         (m_axi_wdata),
      .wstrb         (m_axi_wstrb),
      .wlast         (m_axi_wlast),
      .bvalid        (m_axi_bvalid),
      .bready        (m_axi_bready),
      .bid           (m_axi_bid),
      .bresp         (m_axi_bresp)
  );

  assign m_axi_awlen   = AXI_LEN_LINE;
  assign m_axi_awsize  = AXI_SIZE_BEAT;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_awprot  = 3'b000;

  aby_l1d_atomic u_atomic (
      .clk           (clk),
      .rst_n         (rst_n),
      .start_valid   (accept_atomic),
      .start_op      (dmem.req_op),
      .start_tag     (dmem.req_tag),
      .start_line    (dmem.req_line),
      .start_mask    (dmem.req_mask),
      .start_word    (req_word),
      .start_data    (dmem.req_data),
      .start_data2   (dmem.req_data2),
      .start_mshr    (free_mshr),
      .idle          (atomic_idle),
      .busy          (atomic_busy),
      .line          (atomic_line),
      .mshr          (atomic_mshr),
      .beat_valid    (r_beat && mshr_kind[r_mshr] == MSHR_ATOMIC),
      .beat_index    (r_index),
      .beat_data     (m_axi_rdata),
      .beat_resp     (m_axi_rresp),
      .read_again    (atomic_read_again),
      .line_read_busy(atomic_line_busy),
      .write_valid   (atomic_write_valid),
      .write_data    (atomic_write_data),
      .write_strobe  (atomic_write_strobe),
      .write_sent    (atomic_write_sent),
      .write_pending (atomic_write_pending),
      .b_valid       (atomic_b_valid),
      .b_resp        (atomic_b_resp),
      .resp_valid    (atomic_resp_valid),
      .resp_tag      (atomic_resp_tag),
      .resp_mask     (atomic_resp_mask),
      .resp_data     (atomic_resp_data),
      .resp_err      (atomic_resp_err),
      .resp_taken    (atomic_resp_take),
      .done          (atomic_done)
  );

  // Status and faults
  assign ctx.l1_writes_pending = wq_pending || atomic_write_pending;

  assign fault.valid = store_error;
  assign fault.cause = FAULT_BUS;
  assign fault.pc = '0;
  assign fault.lane = '0;
  assign fault.warp_valid = 1'b0;
  assign fault.warp = '0;

endmodule
