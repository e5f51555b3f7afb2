// Instruction cache, 16 KB, 4-way, 128-byte lines. Tags live in flops and are
// compared in F1, so each data bank (even and odd 8-byte words) reads only the
// hitting way. Misses queue in a small fill table and go out over ifill one
// line at a time. Beats are collected and written into the chosen way two
// words a cycle, and the tag turns valid once the last word is in.
module aby_fetch_icache
  import aby_pkg::*;
#(
    parameter  int unsigned BANKS  = 2,
    parameter  int unsigned FILLS  = 2,
    localparam int unsigned FILL_W = $clog2(FILLS)
) (
    input logic clk,
    input logic rst_n,
    input logic kernel_start,

    // F1 lookup, one per data bank
    output logic                          lookup_ready,
    input  logic  [BANKS-1:0]             lookup_valid,
    input  word_t [BANKS-1:0]             lookup_pc,
    output logic  [BANKS-1:0]             lookup_hit,
    output logic  [BANKS-1:0]             lookup_wait,
    output logic  [BANKS-1:0]             lookup_wait_any,
    output logic  [BANKS-1:0][FILL_W-1:0] lookup_fill,

    // F2 read data
    output logic [BANKS-1:0][63:0] read_data,
    output logic [BANKS-1:0]       read_err,

    // Fill completion
    output logic              fill_done,
    output logic [FILL_W-1:0] fill_done_id,
    output logic              idle,

    aby_ifill_if.fetch ifill
);

  // Geometry
  localparam int unsigned WAYS = 4;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned SETS = ICACHE_BYTES / (WAYS * LINE_BYTES);
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = 32 - LINE_OFF_W - SET_W;
  localparam int unsigned WORD_BITS = 64;
  localparam int unsigned BANK_OFF_W = $clog2(BANKS * WORD_BITS / 8);
  localparam int unsigned BANK_WORDS = LINE_BYTES * 8 / (WORD_BITS * BANKS);
  localparam int unsigned BANK_WORD_W = $clog2(BANK_WORDS);
  localparam int unsigned BANK_DEPTH = SETS * WAYS * BANK_WORDS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned WORDS_PER_BEAT = AXI_DATA_W / WORD_BITS;
  localparam int unsigned LINE_BEATS = AXI_BEATS_PER_LINE;
  localparam int unsigned BEAT_CNT_W = $clog2(LINE_BEATS + 1);

  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [FILL_W-1:0] fill_t;
  typedef logic [LINE_ADDR_W-1:0] line_t;

  // Tag array
  logic [SETS-1:0][WAYS-1:0] tag_valid;
  logic [SETS-1:0][WAYS-1:0] tag_err;
  tag_t [SETS-1:0][WAYS-1:0] tag_value;
  way_t [SETS-1:0] victim_next;

  // Fill table, a queue whose head is the only line on ifill
  logic [FILLS-1:0] fill_valid;
  logic [FILLS-1:0] fill_cancel;
  line_t [FILLS-1:0] fill_line;
  fill_t fill_head;
  fill_t fill_tail;
  logic [FILL_W:0] fill_count;
  logic fill_requested;
  logic [BEAT_CNT_W-1:0] beats_seen;
  logic [BANK_WORD_W-1:0] words_written;
  way_t fill_way;
  logic fill_err;
  logic [LINE_BEATS-1:0][AXI_DATA_W-1:0] line_buffer;

  // Head of the fill table
  line_t head_line;
  set_t head_set;
  tag_t head_tag;
  logic write_now;
  logic fill_complete;

  assign head_line = fill_line[fill_head];
  assign head_set = head_line[SET_W-1:0];
  assign head_tag = head_line[LINE_ADDR_W-1:SET_W];

  assign write_now = fill_valid[fill_head] && fill_requested
    && (beats_seen > BEAT_CNT_W'(words_written >> 1));
  assign fill_complete = write_now && (words_written == BANK_WORD_W'(BANK_WORDS - 1));

  assign lookup_ready = !write_now;
  assign fill_done = fill_complete;
  assign fill_done_id = fill_head;
  // The fill request leaves from registers a cycle after its head entry is
  // known. An entry stays the head until its request has been taken.
  logic  request_valid;
  line_t request_line;
  logic  fill_idle;

  assign idle = fill_idle;
  assign ifill.req_valid = request_valid;
  assign ifill.req_line = request_line;

  // Tag compare
  set_t [BANKS-1:0] lookup_set;
  tag_t [BANKS-1:0] lookup_tag;
  line_t [BANKS-1:0] lookup_line;
  logic [BANKS-1:0][WAYS-1:0] way_hit;
  way_t [BANKS-1:0] hit_way;
  logic [BANKS-1:0] lookup_miss;

  for (genvar b = 0; b < BANKS; b++) begin : g_compare
    assign lookup_line[b] = lookup_pc[b][31:LINE_OFF_W];
    assign lookup_set[b]  = lookup_pc[b][LINE_OFF_W+:SET_W];
    assign lookup_tag[b]  = lookup_pc[b][31-:TAG_W];

    // Tags of the looked-up set through an AND-OR select on the decoded set
    logic [SETS-1:0] set_select;
    tag_t [WAYS-1:0] set_tag;
    logic [WAYS-1:0] set_valid;

    always_comb begin
      for (int s = 0; s < SETS; s++) begin
        set_select[s] = lookup_set[b] == set_t'(s);
      end
      for (int k = 0; k < WAYS; k++) begin
        logic [SETS-1:0] valid_column;
        for (int s = 0; s < SETS; s++) begin
          valid_column[s] = tag_valid[s][k];
        end
        set_valid[k] = |(set_select & valid_column);
        for (int t = 0; t < TAG_W; t++) begin
          logic [SETS-1:0] tag_column;
          for (int s = 0; s < SETS; s++) begin
            tag_column[s] = tag_value[s][k][t];
          end
          set_tag[k][t] = |(set_select & tag_column);
        end
      end
    end

    for (genvar k = 0; k < WAYS; k++) begin : g_way
      assign way_hit[b][k] = set_valid[k] && (set_tag[k] == lookup_tag[b]);
    end

    always_comb begin
      hit_way[b] = '0;
      for (int k = 0; k < WAYS; k++) begin
        if (way_hit[b][k]) begin
          hit_way[b] = way_t'(k);
        end
      end
    end

    assign lookup_hit[b]  = lookup_valid[b] && (way_hit[b] != '0);
    assign lookup_miss[b] = lookup_valid[b] && (way_hit[b] == '0);
  end

  // Miss handling
  logic [BANKS-1:0][FILLS-1:0] fill_match;
  logic [BANKS-1:0] allocate;
  fill_t [BANKS-1:0] allocate_id;

  always_comb begin
    logic [FILL_W:0] taken;

    taken = fill_count;
    allocate = '0;
    allocate_id = '0;
    lookup_wait = '0;
    lookup_wait_any = '0;
    lookup_fill = '0;

    for (int b = 0; b < BANKS; b++) begin
      for (int e = 0; e < FILLS; e++) begin
        fill_match[b][e] = fill_valid[e] && !fill_cancel[e] && (fill_line[e] == lookup_line[b]);
      end
    end

    for (int b = 0; b < BANKS; b++) begin
      allocate_id[b] = fill_t'(fill_tail + fill_t'(taken - fill_count));
      // A lookup never meets a completing fill, because the last word write
      // holds both banks, so a matching entry is always still in the table.
      if (lookup_miss[b]) begin
        if (fill_match[b] != '0) begin
          lookup_wait[b] = 1'b1;
          for (int e = 0; e < FILLS; e++) begin
            if (fill_match[b][e]) begin
              lookup_fill[b] = fill_t'(e);
            end
          end
        end else begin
          for (int other = 0; other < b; other++) begin
            if (allocate[other] && (lookup_line[other] == lookup_line[b])) begin
              lookup_wait[b] = 1'b1;
              lookup_fill[b] = allocate_id[other];
            end
          end
          if (!lookup_wait[b]) begin
            if (taken < (FILL_W + 1)'(FILLS)) begin
              allocate[b] = 1'b1;
              lookup_wait[b] = 1'b1;
              lookup_fill[b] = allocate_id[b];
              taken = taken + 1'b1;
            end else begin
              lookup_wait_any[b] = 1'b1;
            end
          end
        end
      end
    end
  end

  // Fill table update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid <= '0;
      fill_cancel <= '0;
      fill_head <= '0;
      fill_tail <= '0;
      fill_count <= '0;
      fill_requested <= 1'b0;
      beats_seen <= '0;
      words_written <= '0;
      fill_err <= 1'b0;
      fill_idle <= 1'b1;
      request_valid <= 1'b0;
    end else begin
      logic [FILL_W:0] added;

      added = '0;
      for (int b = 0; b < BANKS; b++) begin
        if (allocate[b]) begin
          fill_valid[allocate_id[b]]  <= 1'b1;
          fill_cancel[allocate_id[b]] <= kernel_start;
          added = added + 1'b1;
        end
      end
      fill_tail <= fill_t'(fill_tail + fill_t'(added));
      fill_count <= fill_count + added - (FILL_W + 1)'(fill_complete);
      fill_idle <= (fill_count + added - (FILL_W + 1)'(fill_complete)) == '0;
      request_valid <= fill_valid[fill_head] && !fill_requested
        && !(ifill.req_valid && ifill.req_ready);

      if (kernel_start) begin
        fill_cancel <= '1;
      end

      if (ifill.req_valid && ifill.req_ready) begin
        fill_requested <= 1'b1;
      end

      if (ifill.resp_valid && fill_requested) begin
        beats_seen <= beats_seen + 1'b1;
        fill_err   <= fill_err || ifill.resp_err;
      end

      if (write_now) begin
        words_written <= words_written + 1'b1;
      end

      if (fill_complete) begin
        fill_valid[fill_head] <= 1'b0;
        fill_head <= fill_head + 1'b1;
        fill_requested <= 1'b0;
        beats_seen <= '0;
        words_written <= '0;
        fill_err <= 1'b0;
      end
    end
  end

  // Fill beats
  always_ff @(posedge clk) begin
    if (ifill.resp_valid) begin
      line_buffer[ifill.resp_beat] <= ifill.resp_data;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (allocate[b]) begin
        fill_line[allocate_id[b]] <= lookup_line[b];
      end
    end
    request_line <= head_line;
  end

  // Victim: the lowest invalid way, else the set's round-robin pointer
  way_t victim;
  logic victim_is_invalid;
  logic choose_victim;

  always_comb begin
    victim = victim_next[head_set];
    victim_is_invalid = 1'b0;
    for (int k = WAYS - 1; k >= 0; k--) begin
      if (!tag_valid[head_set][k]) begin
        victim = way_t'(k);
        victim_is_invalid = 1'b1;
      end
    end
  end

  assign choose_victim = ifill.resp_valid && fill_requested && (beats_seen == '0);

  always_ff @(posedge clk) begin
    if (choose_victim) begin
      fill_way <= victim;
    end
  end

  // Tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid   <= '0;
      victim_next <= '0;
    end else begin
      // The victim stops hitting before its first word is overwritten
      if (choose_victim) begin
        tag_valid[head_set][victim] <= 1'b0;
        if (!victim_is_invalid) begin
          victim_next[head_set] <= victim_next[head_set] + 1'b1;
        end
      end
      if (fill_complete && !fill_cancel[fill_head]) begin
        tag_valid[head_set][fill_way] <= 1'b1;
      end
      if (kernel_start) begin
        tag_valid <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fill_complete) begin
      tag_value[head_set][fill_way] <= head_tag;
      tag_err[head_set][fill_way]   <= fill_err;
    end
  end

  // Data banks
  logic [BANK_ADDR_W-1:0] write_addr;
  logic [$clog2(LINE_BEATS)-1:0] write_beat;

  assign write_addr = {head_set, fill_way, words_written};
  assign write_beat = words_written[BANK_WORD_W-1:1];

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic bank_read;
    logic [BANK_ADDR_W-1:0] bank_addr;
    logic [WORD_BITS-1:0] bank_wdata;
    logic [$clog2(WORDS_PER_BEAT)-1:0] beat_word;

    assign bank_read = lookup_hit[b];
    assign beat_word = {words_written[0], 1'(b)};
    assign bank_wdata = line_buffer[write_beat][beat_word*WORD_BITS+:WORD_BITS];
    assign bank_addr = write_now ? write_addr
      : {lookup_set[b], hit_way[b], lookup_pc[b][BANK_OFF_W+:BANK_WORD_W]};

    aby_sram_1p #(
        .WIDTH(WORD_BITS),
        .DEPTH(BANK_DEPTH)
    ) u_data (
        .clk  (clk),
        .en   (bank_read || write_now),
        .we   (write_now),
        .addr (bank_addr),
        .wdata(bank_wdata),
        .rdata(read_data[b])
    );

    always_ff @(posedge clk) begin
      if (bank_read) begin
        read_err[b] <= tag_err[lookup_set[b]][hit_way[b]];
      end
    end
  end

endmodule
