// L1 line fill buffers and R channel.
// The first beat of a load line claims a free fill buffer, and the rest of
// its beats land there in any interleaving across IDs. A complete buffer is
// written to the reserved way a segment at a time when the array port is
// free. A line that found no free buffer goes to its way beat by beat through
// a short queue, which writes the array in cycles nobody else wants it, or
// ahead of everyone once its head beat has waited DIRECT_WAIT cycles.
module aby_l1d_fill
  import aby_pkg::*;
#(
    parameter int unsigned DIRECT_DEPTH = 8,
    parameter int unsigned DIRECT_WAIT = 16,
    localparam int unsigned MSHR_W = $clog2(L1_MSHRS),
    localparam int unsigned FILL_BUFFERS = L1_FILL_BUFFERS,
    localparam int unsigned FB_W = $clog2(FILL_BUFFERS),
    localparam int unsigned SEGMENTS = LINE_WORDS / (L1_READ_BYTES / 4),
    localparam int unsigned SEG_W = (SEGMENTS > 1) ? $clog2(SEGMENTS) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic running,

    // R channel
    input  logic                  rvalid,
    output logic                  rready,
    input  logic [  AXI_ID_W-1:0] rid,
    input  logic [AXI_DATA_W-1:0] rdata,
    input  logic                  rlast,

    // Beat decode
    output logic              r_beat,
    output logic [MSHR_W-1:0] r_mshr,
    output logic [       1:0] r_index,
    output logic              r_load,
    output logic              r_direct,
    output logic              r_fb_new,
    output logic [  FB_W-1:0] r_fb_free,

    // MSHR state
    input logic [L1_MSHRS-1:0]           mshr_load,
    input logic [L1_MSHRS-1:0][     1:0] mshr_beats,
    input logic [L1_MSHRS-1:0]           mshr_complete,
    input logic [L1_MSHRS-1:0]           mshr_installed,
    input logic [L1_MSHRS-1:0]           mshr_no_install,
    input logic [L1_MSHRS-1:0]           mshr_err,
    input logic [L1_MSHRS-1:0]           mshr_has_fb,
    input logic [L1_MSHRS-1:0][FB_W-1:0] mshr_fb,
    input logic [L1_MSHRS-1:0]           mshr_free_now,

    // Array port users
    input logic store_wants_array,
    input logic store_hit_write_now,
    input logic reader_wants_array,

    // Deferred direct beat written to the array
    output logic                  direct_write,
    output logic                  direct_last,
    output logic [    MSHR_W-1:0] direct_mshr,
    output logic [           1:0] direct_index,
    output logic [AXI_DATA_W-1:0] direct_data,

    // Install
    output logic              install_write,
    output logic              install_skip,
    output logic [  FB_W-1:0] install_fb,
    output logic [MSHR_W-1:0] install_mshr,
    output logic [ SEG_W-1:0] install_seg,
    output logic              install_last_seg,

    output logic [FILL_BUFFERS-1:0][LINE_WORDS-1:0][31:0] fb_data
);

  localparam int unsigned BEAT_WORDS = AXI_DATA_W / 32;
  localparam int unsigned DIRECT_PTR_W = $clog2(DIRECT_DEPTH);
  localparam int unsigned WAIT_W = $clog2(DIRECT_WAIT + 1);

  logic [FILL_BUFFERS-1:0] fb_busy;
  logic [FILL_BUFFERS-1:0][MSHR_W-1:0] fb_owner;
  logic r_fb_found;
  logic r_to_fb;
  logic [FB_W-1:0] r_fb;

  // IDs above the MSHR count never occur, and the checker watches for them
  /* verilator lint_off UNUSEDSIGNAL */
  logic rid_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rid_unused = ^rid;
  assign r_beat = rvalid && rready;
  assign r_mshr = rid[MSHR_W-1:0];
  assign r_index = mshr_beats[r_mshr];
  assign r_load = r_beat && mshr_load[r_mshr];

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

  // Install
  logic install_found;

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
  assign install_write = install_found && !install_skip && !direct_write && !store_hit_write_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      install_seg <= '0;
    end else if (install_skip) begin
      install_seg <= '0;
    end else if (install_write) begin
      install_seg <= install_last_seg ? '0 : install_seg + 1'b1;
    end
  end

  // Direct beat queue
  logic [DIRECT_DEPTH-1:0] direct_valid;
  logic [DIRECT_DEPTH-1:0][MSHR_W-1:0] direct_entry_mshr;
  logic [DIRECT_DEPTH-1:0][1:0] direct_entry_index;
  logic [DIRECT_DEPTH-1:0] direct_entry_last;
  logic [DIRECT_DEPTH-1:0][AXI_DATA_W-1:0] direct_entry_data;
  logic [DIRECT_PTR_W-1:0] direct_head;
  logic [DIRECT_PTR_W-1:0] direct_tail;
  logic direct_full;
  logic [WAIT_W-1:0] direct_wait;
  logic direct_aged;
  logic r_would_direct;
  logic others_want_array;

  assign direct_full = direct_valid[direct_tail];
  assign r_would_direct = rvalid && mshr_load[r_mshr] && !mshr_has_fb[r_mshr]
      && !((r_index == 2'd0) && r_fb_found);
  assign rready = running && !(r_would_direct && direct_full);

  // Hitting reads of a spin loop would otherwise hold the port for as long as
  // they spin, and the lines behind them would never complete. Only the age of
  // the head counts, because a rule on occupancy also delays the reads that
  // free direct lines' MSHRs and costs streaming bandwidth.
  assign others_want_array = (install_found && !install_skip) || reader_wants_array || store_wants_array;
  assign direct_aged = direct_wait == WAIT_W'(DIRECT_WAIT);
  assign direct_write = direct_valid[direct_head] && (direct_full || direct_aged || !others_want_array);
  assign direct_mshr = direct_entry_mshr[direct_head];
  assign direct_index = direct_entry_index[direct_head];
  assign direct_last = direct_entry_last[direct_head];
  assign direct_data = direct_entry_data[direct_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_valid <= '0;
      direct_head  <= '0;
      direct_tail  <= '0;
    end else begin
      if (r_direct) begin
        direct_valid[direct_tail] <= 1'b1;
        direct_tail <= direct_tail + 1'b1;
      end
      if (direct_write) begin
        direct_valid[direct_head] <= 1'b0;
        direct_head <= direct_head + 1'b1;
      end
    end
  end

  // Cycles the head beat has waited
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_wait <= '0;
    end else begin
      if (direct_write || !direct_valid[direct_head]) begin
        direct_wait <= '0;
      end else if (direct_wait != WAIT_W'(DIRECT_WAIT)) begin
        direct_wait <= direct_wait + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_direct) begin
      direct_entry_mshr[direct_tail]  <= r_mshr;
      direct_entry_index[direct_tail] <= r_index;
      direct_entry_last[direct_tail]  <= rlast;
      direct_entry_data[direct_tail]  <= rdata;
    end
  end

  // Buffers released by freed MSHRs, one OR tree per buffer
  logic [FILL_BUFFERS-1:0] fb_released;

  always_comb begin
    for (int f = 0; f < FILL_BUFFERS; f++) begin
      logic [L1_MSHRS-1:0] release_match;
      for (int m = 0; m < L1_MSHRS; m++) begin
        release_match[m] = mshr_free_now[m] && mshr_has_fb[m] && (mshr_fb[m] == FB_W'(f));
      end
      fb_released[f] = |release_match;
    end
  end

  // Buffer ownership and data
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_busy <= '0;
    end else begin
      if (r_fb_new) begin
        fb_busy[r_fb_free] <= 1'b1;
      end
      for (int f = 0; f < FILL_BUFFERS; f++) begin
        if (fb_released[f]) begin
          fb_busy[f] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_fb_new) begin
      fb_owner[r_fb_free] <= r_mshr;
    end
    if (r_to_fb) begin
      fb_data[r_fb][r_index*BEAT_WORDS+:BEAT_WORDS] <= rdata;
    end
  end

endmodule
