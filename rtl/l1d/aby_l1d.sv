// L1 data cache and AXI4 master: write-through, no write allocation, MSHRs with merging.
// Requests enter an intake register and are taken from it in order, one line
// a cycle, and a request that must wait for a same-line rule, a free MSHR or a
// free way holds the head. This level makes the accept decision and builds
// store line images, and the intake, tags, array port, fill buffers, reader,
// write queue, atomics and reports sit below.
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
  localparam int unsigned WAY_W = $clog2(L1_WAYS);
  localparam int unsigned COLUMNS = L1_READ_BYTES / 4;
  localparam int unsigned SEGMENTS = LINE_WORDS / COLUMNS;
  localparam int unsigned SEG_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1;
  localparam int unsigned WORD_W = $clog2(LINE_WORDS);
  localparam int unsigned MSHR_W = $clog2(L1_MSHRS);
  localparam int unsigned TARGETS = 4;
  localparam int unsigned TARGET_W = $clog2(TARGETS);
  localparam int unsigned FILL_BUFFERS = L1_FILL_BUFFERS;
  localparam int unsigned FB_W = $clog2(FILL_BUFFERS);
  localparam int unsigned ATOMIC_SLOTS = 4;

  // AXI constants
  localparam logic [7:0] AXI_LEN_LINE = 8'(AXI_BEATS_PER_LINE - 1);
  localparam logic [2:0] AXI_SIZE_BEAT = 3'($clog2(AXI_STRB_W));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;

  logic running;

  // MSHR state
  logic [L1_MSHRS-1:0] mshr_valid;
  logic [L1_MSHRS-1:0][LINE_ADDR_W-1:0] mshr_line;
  logic [L1_MSHRS-1:0] mshr_load;
  logic [L1_MSHRS-1:0] mshr_atomic;
  logic [L1_MSHRS-1:0] mshr_ifill;
  logic [L1_MSHRS-1:0][WAY_W-1:0] mshr_way;
  logic [L1_MSHRS-1:0] mshr_no_install;
  logic [L1_MSHRS-1:0][1:0] mshr_beats;
  logic [L1_MSHRS-1:0] mshr_complete;
  logic [L1_MSHRS-1:0] mshr_installed;
  logic [L1_MSHRS-1:0] mshr_err;
  logic [L1_MSHRS-1:0] mshr_has_fb;
  logic [L1_MSHRS-1:0][FB_W-1:0] mshr_fb;
  logic [L1_MSHRS-1:0][TARGET_W:0] mshr_count;
  logic [L1_MSHRS-1:0] mshr_free_now;

  // Request intake
  logic req_valid;
  dmem_kind_e req_kind;
  lsu_op_e req_op;
  logic [DMEM_TAG_W-1:0] req_tag;
  logic [LINE_ADDR_W-1:0] req_line;
  mask_t req_mask;
  logic [THREADS-1:0][LINE_OFF_W-1:0] req_offset;
  warp_data_t req_data;
  warp_data_t req_data2;
  logic intake_writes;
  logic accept;

  aby_l1d_intake u_intake (
      .clk        (clk),
      .rst_n      (rst_n),
      .running    (running),
      .in_valid   (dmem.req_valid),
      .in_ready   (dmem.req_ready),
      .in_kind    (dmem.req_kind),
      .in_op      (dmem.req_op),
      .in_tag     (dmem.req_tag),
      .in_line    (dmem.req_line),
      .in_mask    (dmem.req_mask),
      .in_offset  (dmem.req_offset),
      .in_data    (dmem.req_data),
      .in_data2   (dmem.req_data2),
      .req_valid  (req_valid),
      .req_taken  (accept),
      .req_kind   (req_kind),
      .req_op     (req_op),
      .req_tag    (req_tag),
      .req_line   (req_line),
      .req_mask   (req_mask),
      .req_offset (req_offset),
      .req_data   (req_data),
      .req_data2  (req_data2),
      .holds_write(intake_writes)
  );

  // Request decode
  logic [SET_W-1:0] req_set;
  logic req_hit;
  logic [WAY_W-1:0] req_hit_way;
  logic req_merge;
  logic [MSHR_W-1:0] req_merge_mshr;
  logic req_completing;
  logic req_line_owned;
  logic req_atomic_line;
  logic req_write_pending;
  logic free_found;
  logic [MSHR_W-1:0] free_mshr;
  logic victim_found;
  logic [THREADS-1:0][WORD_W-1:0] req_word;
  logic req_word_store;

  assign req_set = req_line[SET_W-1:0];
  assign req_word_store = (req_op == LSU_SW);

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      req_word[l] = req_offset[l][LINE_OFF_W-1:2];
    end
  end

  // Store line image
  logic [LINE_WORDS-1:0][31:0] store_data;
  logic [LINE_BYTES-1:0] store_strobe;
  logic [LINE_WORDS-1:0] store_words;

  aby_l1d_store_line u_store_line (
      .op         (req_op),
      .mask       (req_mask),
      .offset     (req_offset),
      .data       (req_data),
      .line_data  (store_data),
      .line_strobe(store_strobe),
      .line_words (store_words)
  );

  // Accept decision
  logic wq_full;
  logic wq_query_hit;
  logic wq_pending;
  logic atomic_slot_free;
  logic atomic_busy;
  logic hit_full;
  logic hit_set_pending;
  logic fence_resp_pending;
  logic array_store_free;
  logic store_hit_write_now;
  logic [SEG_W-1:0] store_seg;

  logic accept_load_hit;
  logic accept_merge;
  logic accept_alloc;
  logic accept_store;
  logic accept_atomic;
  logic accept_fence;
  logic store_hit_write;
  logic ifill_accept;

  assign req_write_pending = wq_query_hit || req_atomic_line;

  aby_l1d_accept #(
      .SEGMENTS(SEGMENTS)
  ) u_accept (
      .clk                (clk),
      .rst_n              (rst_n),
      .running            (running),
      .req_valid          (req_valid),
      .req_kind           (req_kind),
      .req_hit            (req_hit),
      .req_merge          (req_merge),
      .req_completing     (req_completing),
      .req_line_owned     (req_line_owned),
      .req_write_pending  (req_write_pending),
      .req_word_store     (req_word_store),
      .free_found         (free_found),
      .victim_found       (victim_found),
      .hit_full           (hit_full),
      .hit_set_pending    (hit_set_pending),
      .wq_full            (wq_full),
      .wq_pending         (wq_pending),
      .atomic_slot_free   (atomic_slot_free),
      .atomic_busy        (atomic_busy),
      .fence_resp_pending (fence_resp_pending),
      .array_store_free   (array_store_free),
      .store_hit_write_now(store_hit_write_now),
      .ifill_req_valid    (ifill.req_valid),
      .accept             (accept),
      .accept_load_hit    (accept_load_hit),
      .accept_merge       (accept_merge),
      .accept_alloc       (accept_alloc),
      .accept_store       (accept_store),
      .accept_atomic      (accept_atomic),
      .accept_fence       (accept_fence),
      .store_hit_write    (store_hit_write),
      .store_seg          (store_seg),
      .ifill_accept       (ifill_accept)
  );

  // Tags and MSHR file
  logic invalidate_all;
  logic r_beat;
  logic [MSHR_W-1:0] r_mshr;
  logic [1:0] r_index;
  logic r_last_beat;
  logic r_error;
  logic r_load;
  logic r_direct;
  logic direct_write;
  logic direct_last;
  logic [MSHR_W-1:0] direct_mshr;
  logic [1:0] direct_index;
  logic [AXI_DATA_W-1:0] direct_data;
  logic r_fb_new;
  logic [FB_W-1:0] r_fb_free;
  logic install_write;
  logic install_skip;
  logic [FB_W-1:0] install_fb;
  logic [MSHR_W-1:0] install_mshr;
  logic [SEG_W-1:0] install_seg;
  logic install_last_seg;
  logic serve_found;
  logic [MSHR_W-1:0] serve_pick;
  logic serve_claim;
  logic served_valid;
  logic [MSHR_W-1:0] served_mshr;
  logic atomic_done;
  logic [MSHR_W-1:0] atomic_done_mshr;
  logic atomic_read_again;
  logic [MSHR_W-1:0] atomic_again_mshr;
  logic [ATOMIC_SLOTS-1:0][LINE_ADDR_W-1:0] atomic_line;
  logic [ATOMIC_SLOTS-1:0] atomic_line_busy;
  logic wq_head_valid;
  logic [LINE_ADDR_W-1:0] wq_head_line;
  logic wq_head_blocked;

  assign invalidate_all  = accept_fence || ctx.kernel_start;
  assign ifill.req_ready = ifill_accept;

  aby_l1d_mshr #(
      .ATOMIC_SLOTS(ATOMIC_SLOTS)
  ) u_mshr (
      .clk              (clk),
      .rst_n            (rst_n),
      .req_kind         (req_kind),
      .req_line         (req_line),
      .req_word_store   (req_word_store),
      .req_hit          (req_hit),
      .req_hit_way      (req_hit_way),
      .req_merge        (req_merge),
      .req_merge_mshr   (req_merge_mshr),
      .req_completing   (req_completing),
      .req_line_owned   (req_line_owned),
      .req_atomic_line  (req_atomic_line),
      .free_found       (free_found),
      .free_mshr        (free_mshr),
      .victim_found     (victim_found),
      .accept_alloc     (accept_alloc),
      .accept_merge     (accept_merge),
      .accept_store     (accept_store),
      .accept_atomic    (accept_atomic),
      .invalidate_all   (invalidate_all),
      .ifill_accept     (ifill_accept),
      .ifill_line       (ifill.req_line),
      .r_beat           (r_beat),
      .r_mshr           (r_mshr),
      .r_last           (r_last_beat),
      .r_error          (r_error),
      .r_load           (r_load),
      .r_direct         (r_direct),
      .direct_write     (direct_write),
      .direct_last      (direct_last),
      .direct_mshr      (direct_mshr),
      .r_fb_new         (r_fb_new),
      .r_fb_free        (r_fb_free),
      .install_skip     (install_skip),
      .install_write    (install_write),
      .install_last_seg (install_last_seg),
      .install_mshr     (install_mshr),
      .serve_found      (serve_found),
      .serve_pick       (serve_pick),
      .serve_claim      (serve_claim),
      .served_valid     (served_valid),
      .served_mshr      (served_mshr),
      .atomic_done      (atomic_done),
      .atomic_done_mshr (atomic_done_mshr),
      .atomic_read_again(atomic_read_again),
      .atomic_again_mshr(atomic_again_mshr),
      .wq_head_valid    (wq_head_valid),
      .wq_head_line     (wq_head_line),
      .wq_head_blocked  (wq_head_blocked),
      .atomic_line      (atomic_line),
      .atomic_line_busy (atomic_line_busy),
      .mshr_valid       (mshr_valid),
      .mshr_line        (mshr_line),
      .mshr_load        (mshr_load),
      .mshr_atomic      (mshr_atomic),
      .mshr_ifill       (mshr_ifill),
      .mshr_way         (mshr_way),
      .mshr_no_install  (mshr_no_install),
      .mshr_beats       (mshr_beats),
      .mshr_complete    (mshr_complete),
      .mshr_installed   (mshr_installed),
      .mshr_err         (mshr_err),
      .mshr_has_fb      (mshr_has_fb),
      .mshr_fb          (mshr_fb),
      .mshr_count       (mshr_count),
      .mshr_free_now    (mshr_free_now),
      .arvalid          (m_axi_arvalid),
      .arready          (m_axi_arready),
      .arid             (m_axi_arid),
      .araddr           (m_axi_araddr),
      .arlock           (m_axi_arlock)
  );

  assign m_axi_arlen   = AXI_LEN_LINE;
  assign m_axi_arsize  = AXI_SIZE_BEAT;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign m_axi_arprot  = 3'b000;

  // Fill buffers and R channel
  logic reader_wants_array;
  logic [FILL_BUFFERS-1:0][LINE_WORDS-1:0][31:0] fb_data;

  aby_l1d_fill u_fill (
      .clk                (clk),
      .rst_n              (rst_n),
      .running            (running),
      .rvalid             (m_axi_rvalid),
      .rready             (m_axi_rready),
      .rid                (m_axi_rid),
      .rdata              (m_axi_rdata),
      .rlast              (m_axi_rlast),
      .r_beat             (r_beat),
      .r_mshr             (r_mshr),
      .r_index            (r_index),
      .r_load             (r_load),
      .r_direct           (r_direct),
      .r_fb_new           (r_fb_new),
      .r_fb_free          (r_fb_free),
      .mshr_load          (mshr_load),
      .mshr_beats         (mshr_beats),
      .mshr_complete      (mshr_complete),
      .mshr_installed     (mshr_installed),
      .mshr_no_install    (mshr_no_install),
      .mshr_err           (mshr_err),
      .mshr_has_fb        (mshr_has_fb),
      .mshr_fb            (mshr_fb),
      .mshr_free_now      (mshr_free_now),
      .store_wants_array  (store_hit_write),
      .store_hit_write_now(store_hit_write_now),
      .reader_wants_array (reader_wants_array),
      .direct_write       (direct_write),
      .direct_last        (direct_last),
      .direct_mshr        (direct_mshr),
      .direct_index       (direct_index),
      .direct_data        (direct_data),
      .install_write      (install_write),
      .install_skip       (install_skip),
      .install_fb         (install_fb),
      .install_mshr       (install_mshr),
      .install_seg        (install_seg),
      .install_last_seg   (install_last_seg),
      .fb_data            (fb_data)
  );

  assign r_last_beat = m_axi_rlast;
  assign r_error = m_axi_rresp[1];

  // Instruction fill beats go to fetch a cycle later, and fetch takes every beat
  logic ifill_beat;

  assign ifill_beat = r_beat && mshr_ifill[r_mshr];

  // Data reader and responses
  logic issue_read;
  logic [SET_W-1:0] issue_set;
  logic [WAY_W-1:0] issue_way;
  logic [SEG_W-1:0] issue_seg;
  logic [COLUMNS-1:0][31:0] array_rdata;
  logic atomic_resp_valid;
  logic [DMEM_TAG_W-1:0] atomic_resp_tag;
  mask_t atomic_resp_mask;
  warp_data_t atomic_resp_data;
  logic atomic_resp_err;
  logic atomic_resp_take;

  aby_l1d_reader u_reader (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_tag            (req_tag),
      .req_mask           (req_mask),
      .req_word           (req_word),
      .req_set            (req_set),
      .req_hit_way        (req_hit_way),
      .req_merge_mshr     (req_merge_mshr),
      .free_mshr          (free_mshr),
      .accept_load_hit    (accept_load_hit),
      .accept_merge       (accept_merge),
      .accept_alloc       (accept_alloc),
      .accept_fence       (accept_fence),
      .hit_full           (hit_full),
      .hit_set_pending    (hit_set_pending),
      .fence_resp_pending (fence_resp_pending),
      .mshr_line          (mshr_line),
      .mshr_way           (mshr_way),
      .mshr_err           (mshr_err),
      .mshr_has_fb        (mshr_has_fb),
      .mshr_fb            (mshr_fb),
      .mshr_count         (mshr_count),
      .serve_found        (serve_found),
      .serve_pick         (serve_pick),
      .serve_claim        (serve_claim),
      .served_valid       (served_valid),
      .served_mshr        (served_mshr),
      .direct_write       (direct_write),
      .store_hit_write_now(store_hit_write_now),
      .install_write      (install_write),
      .wants_array        (reader_wants_array),
      .issue_read         (issue_read),
      .issue_set          (issue_set),
      .issue_way          (issue_way),
      .issue_seg          (issue_seg),
      .array_rdata        (array_rdata),
      .fb_data            (fb_data),
      .atomic_resp_valid  (atomic_resp_valid),
      .atomic_resp_tag    (atomic_resp_tag),
      .atomic_resp_mask   (atomic_resp_mask),
      .atomic_resp_data   (atomic_resp_data),
      .atomic_resp_err    (atomic_resp_err),
      .atomic_resp_take   (atomic_resp_take),
      .resp_valid         (dmem.resp_valid),
      .resp_ready         (dmem.resp_ready),
      .resp_tag           (dmem.resp_tag),
      .resp_mask          (dmem.resp_mask),
      .resp_data          (dmem.resp_data),
      .resp_err           (dmem.resp_err)
  );

  // Data array port
  assign array_store_free = !direct_write;
  assign store_hit_write_now = running && req_valid && (req_kind == DMEM_STORE) && store_hit_write
      && array_store_free && !wq_full && !req_completing && !hit_set_pending;

  aby_l1d_array #(
      .SETS        (SETS),
      .COLUMNS     (COLUMNS),
      .SEGMENTS    (SEGMENTS),
      .FILL_BUFFERS(FILL_BUFFERS)
  ) u_array (
      .clk          (clk),
      .direct_write (direct_write),
      .direct_mshr  (direct_mshr),
      .direct_index (direct_index),
      .direct_data  (direct_data),
      .store_write  (store_hit_write_now),
      .store_set    (req_set),
      .store_way    (req_hit_way),
      .store_seg    (store_seg),
      .store_words  (store_words),
      .store_data   (store_data),
      .install_write(install_write),
      .install_mshr (install_mshr),
      .install_fb   (install_fb),
      .install_seg  (install_seg),
      .issue_read   (issue_read),
      .issue_set    (issue_set),
      .issue_way    (issue_way),
      .issue_seg    (issue_seg),
      .mshr_line    (mshr_line),
      .mshr_way     (mshr_way),
      .fb_data      (fb_data),
      .rdata        (array_rdata)
  );

  // Write path and atomics
  logic atomic_write_valid;
  logic [AXI_ID_W-1:0] atomic_write_id;
  logic [LINE_ADDR_W-1:0] atomic_write_line;
  logic [LINE_WORDS-1:0][31:0] atomic_write_data;
  logic [LINE_BYTES-1:0] atomic_write_strobe;
  logic atomic_write_sent;
  logic atomic_b_valid;
  logic [1:0] atomic_b_resp;
  logic store_error;

  aby_l1d_wq u_wq (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_valid    (accept_store),
      .push_line     (req_line),
      .push_data     (store_data),
      .push_strobe   (store_strobe),
      .full          (wq_full),
      .query_line    (req_line),
      .query_hit     (wq_query_hit),
      .pending       (wq_pending),
      .head_valid    (wq_head_valid),
      .head_line     (wq_head_line),
      .head_blocked  (wq_head_blocked),
      .atomic_valid  (atomic_write_valid),
      .atomic_id     (atomic_write_id),
      .atomic_line   (atomic_write_line),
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

  aby_l1d_atomic #(
      .SLOTS(ATOMIC_SLOTS)
  ) u_atomic (
      .clk                (clk),
      .rst_n              (rst_n),
      .start_valid        (accept_atomic),
      .start_op           (req_op),
      .start_tag          (req_tag),
      .start_line         (req_line),
      .start_mask         (req_mask),
      .start_word         (req_word),
      .start_data         (req_data),
      .start_data2        (req_data2),
      .start_mshr         (free_mshr),
      .slot_free          (atomic_slot_free),
      .busy               (atomic_busy),
      .slot_line          (atomic_line),
      .slot_line_read_busy(atomic_line_busy),
      .beat_valid         (r_beat && mshr_atomic[r_mshr]),
      .beat_mshr          (r_mshr),
      .beat_index         (r_index),
      .beat_data          (m_axi_rdata),
      .beat_resp          (m_axi_rresp),
      .read_again         (atomic_read_again),
      .again_mshr         (atomic_again_mshr),
      .write_valid        (atomic_write_valid),
      .write_id           (atomic_write_id),
      .write_line         (atomic_write_line),
      .write_data         (atomic_write_data),
      .write_strobe       (atomic_write_strobe),
      .write_sent         (atomic_write_sent),
      .b_valid            (atomic_b_valid),
      .b_id               (m_axi_bid),
      .b_resp             (atomic_b_resp),
      .resp_valid         (atomic_resp_valid),
      .resp_tag           (atomic_resp_tag),
      .resp_mask          (atomic_resp_mask),
      .resp_data          (atomic_resp_data),
      .resp_err           (atomic_resp_err),
      .resp_taken         (atomic_resp_take),
      .done               (atomic_done),
      .done_mshr          (atomic_done_mshr)
  );

  // Reports to the load-store unit, fetch and control
  aby_l1d_report u_report (
      .clk           (clk),
      .rst_n         (rst_n),
      .accept        (accept),
      .req_kind      (req_kind),
      .req_hit       (req_hit),
      .req_tag       (req_tag),
      .accept_store  (accept_store),
      .accept_atomic (accept_atomic),
      .fill_beat     (ifill_beat),
      .fill_index    (r_index),
      .fill_data     (m_axi_rdata),
      .fill_last     (r_last_beat),
      .fill_error    (r_error),
      .store_error   (store_error),
      .wq_pending    (wq_pending),
      .atomic_busy   (atomic_busy),
      .intake_writes (intake_writes),
      .miss_valid    (dmem.miss_valid),
      .miss_tag      (dmem.miss_tag),
      .l1_hits       (count.l1_hits),
      .l1_misses     (count.l1_misses),
      .ifill_valid   (ifill.resp_valid),
      .ifill_beat    (ifill.resp_beat),
      .ifill_data    (ifill.resp_data),
      .ifill_last    (ifill.resp_last),
      .ifill_err     (ifill.resp_err),
      .fault_valid   (fault.valid),
      .writes_pending(ctx.l1_writes_pending)
  );

  assign fault.cause = FAULT_BUS;
  assign fault.pc = '0;
  assign fault.lane = '0;
  assign fault.warp_valid = 1'b0;
  assign fault.warp = '0;

endmodule
