// L1 write path: store queue, AXI write issue and in-order B tracking.
// Stores wait in a small data queue until no older read of their line is in
// flight, then go out as one four-beat burst on AWID 0. The line address moves
// to a B tracker that drains in order, because every store shares one AWID.
// Exclusive writes of the atomic unit share the issuer and take priority.
module aby_l1d_wq
  import aby_pkg::*;
#(
    parameter int unsigned DATA_DEPTH = 4,
    parameter int unsigned B_DEPTH = 16
) (
    input logic clk,
    input logic rst_n,

    // Store push from the request stage
    input  logic                         push_valid,
    input  logic [LINE_ADDR_W-1:0]       push_line,
    input  logic [ LINE_WORDS-1:0][31:0] push_data,
    input  logic [ LINE_BYTES-1:0]       push_strobe,
    output logic                         full,

    // Line search for same-line ordering
    input  logic [LINE_ADDR_W-1:0] query_line,
    output logic                   query_hit,
    output logic                   pending,

    // Head line and whether an older read of it is still in flight
    output logic                   head_valid,
    output logic [LINE_ADDR_W-1:0] head_line,
    input  logic                   head_blocked,

    // Exclusive write of the atomic unit
    input  logic                         atomic_valid,
    input  logic [   AXI_ID_W-1:0]       atomic_id,
    input  logic [LINE_ADDR_W-1:0]       atomic_line,
    input  logic [ LINE_WORDS-1:0][31:0] atomic_data,
    input  logic [ LINE_BYTES-1:0]       atomic_strobe,
    output logic                         atomic_sent,
    output logic                         atomic_b_valid,
    output logic [            1:0]       atomic_b_resp,

    // Bus error on a store
    output logic store_error,

    // AXI4 write channels
    output logic                  awvalid,
    input  logic                  awready,
    output logic [  AXI_ID_W-1:0] awid,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic                  awlock,
    output logic                  wvalid,
    input  logic                  wready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic                  wlast,
    input  logic                  bvalid,
    output logic                  bready,
    input  logic [  AXI_ID_W-1:0] bid,
    input  logic [           1:0] bresp
);

  localparam int unsigned DATA_PTR_W = $clog2(DATA_DEPTH);
  localparam int unsigned B_PTR_W = $clog2(B_DEPTH);
  localparam int unsigned BEAT_WORDS = AXI_DATA_W / 32;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;

  // Store data queue
  logic [DATA_DEPTH-1:0][LINE_ADDR_W-1:0] data_line;
  logic [DATA_DEPTH-1:0][LINE_WORDS-1:0][31:0] data_words;
  logic [DATA_DEPTH-1:0][LINE_BYTES-1:0] data_strobe;
  logic [DATA_DEPTH-1:0] data_valid;
  logic [DATA_PTR_W-1:0] data_head;
  logic [DATA_PTR_W-1:0] data_tail;
  logic data_pop;

  // Lines written and not yet acknowledged
  logic [B_DEPTH-1:0][LINE_ADDR_W-1:0] b_line;
  logic [B_DEPTH-1:0] b_valid;
  logic [B_PTR_W-1:0] b_head;
  logic [B_PTR_W-1:0] b_tail;
  logic b_push;
  logic b_pop;

  // Issuer
  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_STORE,
    ISSUE_ATOMIC
  } issue_e;
  issue_e issue_state;
  logic aw_done;
  logic [1:0] w_beat;
  logic w_done;
  logic burst_done;
  logic start_store;
  logic start_atomic;
  logic [LINE_WORDS-1:0][31:0] issue_data;
  logic [LINE_BYTES-1:0] issue_strobe;

  assign full = data_valid[data_tail] || b_valid[b_tail];
  assign head_valid = data_valid[data_head];
  assign head_line = data_line[data_head];
  assign pending = |data_valid || |b_valid;

  logic [DATA_DEPTH-1:0] data_match;
  logic [B_DEPTH-1:0] b_match;

  always_comb begin
    for (int i = 0; i < DATA_DEPTH; i++) begin
      data_match[i] = data_valid[i] && (data_line[i] == query_line);
    end
    for (int i = 0; i < B_DEPTH; i++) begin
      b_match[i] = b_valid[i] && (b_line[i] == query_line);
    end
  end
  assign query_hit = |data_match || |b_match;

  // Queue updates
  assign start_atomic = (issue_state == ISSUE_IDLE) && atomic_valid;
  assign start_store = (issue_state == ISSUE_IDLE) && !atomic_valid && head_valid && !head_blocked
      && !b_valid[b_tail];
  assign b_push = start_store;
  assign b_pop = bvalid && bready && (bid == AXI_STORE_ID);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_valid <= '0;
      data_head <= '0;
      data_tail <= '0;
      b_valid <= '0;
      b_head <= '0;
      b_tail <= '0;
    end else begin
      if (push_valid) begin
        data_valid[data_tail] <= 1'b1;
        data_tail <= data_tail + 1'b1;
      end
      if (data_pop) begin
        data_valid[data_head] <= 1'b0;
        data_head <= data_head + 1'b1;
      end
      if (b_push) begin
        b_valid[b_tail] <= 1'b1;
        b_tail <= b_tail + 1'b1;
      end
      if (b_pop) begin
        b_valid[b_head] <= 1'b0;
        b_head <= b_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid) begin
      data_line[data_tail]   <= push_line;
      data_words[data_tail]  <= push_data;
      data_strobe[data_tail] <= push_strobe;
    end
    if (b_push) begin
      b_line[b_tail] <= data_line[data_head];
    end
  end

  // AW and W of one burst go out together
  assign issue_data = (issue_state == ISSUE_ATOMIC) ? atomic_data : data_words[data_head];
  assign issue_strobe = (issue_state == ISSUE_ATOMIC) ? atomic_strobe : data_strobe[data_head];
  assign w_done = !wvalid || (wready && wlast);
  assign burst_done = (issue_state != ISSUE_IDLE) && (aw_done || awready) && w_done;
  assign data_pop = burst_done && (issue_state == ISSUE_STORE);
  assign atomic_sent = burst_done && (issue_state == ISSUE_ATOMIC);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_state <= ISSUE_IDLE;
      awvalid <= 1'b0;
      wvalid <= 1'b0;
      aw_done <= 1'b0;
      w_beat <= '0;
    end else begin
      case (issue_state)
        ISSUE_IDLE: begin
          if (start_atomic || start_store) begin
            issue_state <= start_atomic ? ISSUE_ATOMIC : ISSUE_STORE;
            awvalid <= 1'b1;
            wvalid <= 1'b1;
            aw_done <= 1'b0;
            w_beat <= '0;
          end
        end
        default: begin
          if (awvalid && awready) begin
            awvalid <= 1'b0;
            aw_done <= 1'b1;
          end
          if (wvalid && wready) begin
            w_beat <= w_beat + 1'b1;
            if (wlast) begin
              wvalid <= 1'b0;
            end
          end
          if (burst_done) begin
            issue_state <= ISSUE_IDLE;
          end
        end
      endcase
    end
  end

  // AW payload follows the burst's source
  always_ff @(posedge clk) begin
    if (start_atomic) begin
      awid   <= atomic_id;
      awaddr <= {atomic_line, {LINE_OFF_W{1'b0}}};
      awlock <= 1'b1;
    end else if (start_store) begin
      awid   <= AXI_STORE_ID;
      awaddr <= {data_line[data_head], {LINE_OFF_W{1'b0}}};
      awlock <= 1'b0;
    end
  end

  assign wdata = issue_data[w_beat*BEAT_WORDS+:BEAT_WORDS];
  assign wstrb = issue_strobe[w_beat*AXI_STRB_W+:AXI_STRB_W];
  assign wlast = (w_beat == 2'(AXI_BEATS_PER_LINE - 1));

  // B responses
  assign bready = rst_n;
  assign atomic_b_valid = bvalid && bready && (bid != AXI_STORE_ID);
  assign atomic_b_resp = bresp;
  assign store_error = b_pop && (bresp != RESP_OKAY) && (bresp != RESP_EXOKAY);

endmodule
