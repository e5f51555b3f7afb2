// L1 data reader and response register.
// Hits wait in a short queue, and a completed MSHR hands its merged loads over
// one target at a time from the target RAM. Either kind of job reads its line
// from the array (one segment a cycle) or from its fill buffer, and the lanes
// pick their words on the way into the response register, which fence and
// atomic responses share ahead of the reader.
module aby_l1d_reader
  import aby_pkg::*;
#(
    localparam int unsigned SETS = L1_BYTES / (LINE_BYTES * L1_WAYS),
    localparam int unsigned SET_W = $clog2(SETS),
    localparam int unsigned WAY_W = $clog2(L1_WAYS),
    localparam int unsigned WORD_W = $clog2(LINE_WORDS),
    localparam int unsigned COLUMNS = L1_READ_BYTES / 4,
    localparam int unsigned SEGMENTS = LINE_WORDS / COLUMNS,
    localparam int unsigned SEG_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1,
    localparam int unsigned MSHR_W = $clog2(L1_MSHRS),
    localparam int unsigned TARGETS = 4,
    localparam int unsigned TARGET_W = $clog2(TARGETS),
    localparam int unsigned FILL_BUFFERS = L1_FILL_BUFFERS,
    localparam int unsigned FB_W = $clog2(FILL_BUFFERS)
) (
    input logic clk,
    input logic rst_n,

    // Request fields
    input  logic  [DMEM_TAG_W-1:0]             req_tag,
    input  mask_t                              req_mask,
    input  logic  [   THREADS-1:0][WORD_W-1:0] req_word,
    input  logic  [     SET_W-1:0]             req_set,
    input  logic  [     WAY_W-1:0]             req_hit_way,
    input  logic  [    MSHR_W-1:0]             req_merge_mshr,
    input  logic  [    MSHR_W-1:0]             free_mshr,
    input  logic                               accept_load_hit,
    input  logic                               accept_merge,
    input  logic                               accept_alloc,
    input  logic                               accept_fence,
    output logic                               hit_full,
    output logic                               hit_set_pending,
    output logic                               fence_resp_pending,

    // MSHR state
    input logic [L1_MSHRS-1:0][LINE_ADDR_W-1:0] mshr_line,
    input logic [L1_MSHRS-1:0][      WAY_W-1:0] mshr_way,
    input logic [L1_MSHRS-1:0]                  mshr_err,
    input logic [L1_MSHRS-1:0]                  mshr_has_fb,
    input logic [L1_MSHRS-1:0][       FB_W-1:0] mshr_fb,
    input logic [L1_MSHRS-1:0][     TARGET_W:0] mshr_count,

    // Target serving
    input  logic              serve_found,
    input  logic [MSHR_W-1:0] serve_pick,
    output logic              serve_claim,
    output logic              served_valid,
    output logic [MSHR_W-1:0] served_mshr,

    // Array and fill buffers
    input  logic                                          direct_write,
    input  logic                                          store_hit_write_now,
    input  logic                                          install_write,
    output logic                                          wants_array,
    output logic                                          issue_read,
    output logic [       SET_W-1:0]                       issue_set,
    output logic [       WAY_W-1:0]                       issue_way,
    output logic [       SEG_W-1:0]                       issue_seg,
    input  logic [     COLUMNS-1:0][          31:0]       array_rdata,
    input  logic [FILL_BUFFERS-1:0][LINE_WORDS-1:0][31:0] fb_data,

    // Atomic responses
    input  logic                        atomic_resp_valid,
    input  logic       [DMEM_TAG_W-1:0] atomic_resp_tag,
    input  mask_t                       atomic_resp_mask,
    input  warp_data_t                  atomic_resp_data,
    input  logic                        atomic_resp_err,
    output logic                        atomic_resp_take,

    // Response to the load-store unit
    output logic                        resp_valid,
    input  logic                        resp_ready,
    output logic       [DMEM_TAG_W-1:0] resp_tag,
    output mask_t                       resp_mask,
    output warp_data_t                  resp_data,
    output logic                        resp_err
);

  localparam int unsigned HIT_DEPTH = 4;
  localparam int unsigned HIT_PTR_W = $clog2(HIT_DEPTH);

  // Load target as kept in the target RAM
  typedef struct packed {
    logic [DMEM_TAG_W-1:0] tag;
    mask_t mask;
    logic [THREADS-1:0][WORD_W-1:0] word;
  } target_t;

  // Read job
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

  // Target RAM
  logic target_en;
  logic target_we;
  logic [MSHR_W+TARGET_W-1:0] target_addr;
  target_t target_wdata;
  target_t target_rdata;
  logic serve_read;
  logic [MSHR_W-1:0] serve_mshr;
  logic [TARGET_W-1:0] serve_index;

  typedef enum logic [1:0] {
    SERVE_IDLE,
    SERVE_READ,
    SERVE_PRESENT
  } serve_e;
  serve_e serve_state;
  logic   serve_job_valid;
  job_t   serve_job;
  logic   serve_job_taken;
  logic   serve_job_last;

  // Request writes win the port, so merges and new misses are taken every
  // cycle. The server only waits, because a stream of writes is bounded by the
  // free MSHRs and by the targets of the open ones.
  logic target_write;

  assign target_write = accept_merge || accept_alloc;
  assign serve_read = (serve_state == SERVE_READ) && !target_write;
  assign target_en = serve_read || target_write;
  assign target_we = target_write;
  assign target_wdata = '{tag: req_tag, mask: req_mask, word: req_word};

  always_comb begin
    if (accept_merge) begin
      target_addr = {req_merge_mshr, mshr_count[req_merge_mshr][TARGET_W-1:0]};
    end else if (accept_alloc) begin
      target_addr = {free_mshr, TARGET_W'(0)};
    end else begin
      target_addr = {serve_mshr, serve_index};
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

  // Target serving: one target read from the RAM, then one reader job
  assign serve_claim = (serve_state == SERVE_IDLE) && serve_found;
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
          if (serve_read) begin
            serve_state <= SERVE_PRESENT;
          end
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
    hit_new.tag = req_tag;
    hit_new.mask = req_mask;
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

  // Issue, capture and hold
  logic issue_valid;
  job_t issue_job;
  logic issue_from_serve;
  logic issue_last_seg;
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

  // A hit job part way through its segments keeps the reader, because a serve
  // job taking over would inherit the hit's earlier segments
  logic issue_hit_active;

  assign issue_from_serve = serve_job_valid && !issue_hit_active;
  assign issue_valid = serve_job_valid || hit_valid[hit_head];
  assign issue_job = issue_from_serve ? serve_job : hit_job[hit_head];
  assign issue_last_seg = (SEGMENTS == 1) || (issue_seg == SEG_W'(SEGMENTS - 1)) || issue_job.from_fb;
  assign issue_set = issue_job.set;
  assign issue_way = issue_job.way;
  assign wants_array = issue_valid && !issue_job.from_fb && (issue_seg != '0 || reader_free_next);

  // A new job starts only when its line will have a place to land
  assign reader_free_next = !held_valid && !(capture_valid && capture_last && !resp_take_reader);
  assign issue_read = issue_valid && !issue_job.from_fb && !direct_write && !store_hit_write_now
      && !install_write && (issue_seg != '0 || reader_free_next);
  assign issue_done = issue_valid && (issue_job.from_fb ? reader_free_next : (issue_read && issue_last_seg));
  assign serve_job_taken = issue_from_serve && issue_done;
  assign hit_pop = !issue_from_serve && issue_done;
  // A queued hit of the request's set holds off a store hit and a new fill of
  // that set, which could otherwise change the way before the hit reads it
  logic [HIT_DEPTH-1:0] hit_set_match;

  always_comb begin
    for (int i = 0; i < HIT_DEPTH; i++) begin
      hit_set_match[i] = hit_valid[i] && (hit_job[i].set == req_set);
    end
  end
  assign hit_set_pending = |hit_set_match;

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
  logic [DMEM_TAG_W-1:0] fence_tag;

  assign reader_out_valid = held_valid || (capture_valid && capture_last);
  assign reader_out_job = held_valid ? held_job : capture_job;
  assign reader_out_line = held_valid ? held_line : gather_line;
  assign resp_free = !resp_valid || resp_ready;
  assign fence_resp_take = resp_free && fence_resp_pending;
  assign atomic_resp_take = resp_free && !fence_resp_pending && atomic_resp_valid;
  assign resp_take_reader = resp_free && !fence_resp_pending && !atomic_resp_valid && reader_out_valid;
  assign served_valid = resp_take_reader && reader_out_job.fill;
  assign served_mshr = reader_out_job.mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_valid <= 1'b0;
    end else if (fence_resp_take || atomic_resp_take || resp_take_reader) begin
      resp_valid <= 1'b1;
    end else if (resp_ready) begin
      resp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fence_resp_take) begin
      resp_tag  <= fence_tag;
      resp_mask <= '0;
      resp_err  <= 1'b0;
    end else if (atomic_resp_take) begin
      resp_tag  <= atomic_resp_tag;
      resp_mask <= atomic_resp_mask;
      resp_data <= atomic_resp_data;
      resp_err  <= atomic_resp_err;
    end else if (resp_take_reader) begin
      resp_tag  <= reader_out_job.tag;
      resp_mask <= reader_out_job.mask;
      resp_err  <= reader_out_job.err;
      for (int l = 0; l < THREADS; l++) begin
        resp_data[l] <= reader_out_line[reader_out_job.word[l]];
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
      fence_tag <= req_tag;
    end
  end

endmodule
