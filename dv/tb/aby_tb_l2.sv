// Behavioural L2: AXI4 slave over a sparse C memory, with random latency, reordering across
// IDs, interleaved read data, backpressure, an exclusive monitor and error injection.
module aby_tb_l2
  import aby_pkg::*;
  import aby_tb_pkg::*;
(
  input logic clk,
  input logic rst_n,

  input  logic                  awvalid,
  output logic                  awready,
  input  logic [  AXI_ID_W-1:0] awid,
  input  logic [AXI_ADDR_W-1:0] awaddr,
  input  logic [           7:0] awlen,
  input  logic [           2:0] awsize,
  input  logic [           1:0] awburst,
  input  logic                  awlock,
  input  logic                  wvalid,
  output logic                  wready,
  input  logic [AXI_DATA_W-1:0] wdata,
  input  logic [AXI_STRB_W-1:0] wstrb,
  input  logic                  wlast,
  output logic                  bvalid,
  input  logic                  bready,
  output logic [  AXI_ID_W-1:0] bid,
  output logic [           1:0] bresp,
  input  logic                  arvalid,
  output logic                  arready,
  input  logic [  AXI_ID_W-1:0] arid,
  input  logic [AXI_ADDR_W-1:0] araddr,
  input  logic [           7:0] arlen,
  input  logic [           2:0] arsize,
  input  logic [           1:0] arburst,
  input  logic                  arlock,
  output logic                  rvalid,
  input  logic                  rready,
  output logic [  AXI_ID_W-1:0] rid,
  output logic [AXI_DATA_W-1:0] rdata,
  output logic [           1:0] rresp,
  output logic                  rlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned BUS_BYTES = AXI_DATA_W / 8;
  localparam int unsigned IDS = 1 << AXI_ID_W;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [31:0] addr;
    int len;
    int size;
    bit lock;
    longint due;
    int beat;
    logic [1:0] resp;
  } burst_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [31:0] addr;
    longint due;
    logic [1:0] resp;
  } bresp_t;

  typedef struct {
    bit valid;
    logic [31:0] addr;
    int len;
    int size;
  } reservation_t;

  // Settings, from plusargs
  int latency_min = 20;
  int latency_max = 300;
  int stall_percent = 20;
  int read_error_at = 0;
  bit read_error_line_set = 0;
  logic [31:0] read_error_line;
  int write_error_at = 0;
  bit decerr = 0;
  bit no_monitor = 0;
  int exclusive_failures = 0;
  bit slow_set = 0;
  logic [31:0] slow_low;
  logic [31:0] slow_high;
  int slow_min;
  int slow_max;

  // State
  burst_t reads[$];
  burst_t writes[$];
  bresp_t responses[$];
  reservation_t reservation[IDS];
  longint now;
  int read_count;
  int write_count;
  int max_outstanding;
  int dropped_reads;
  int dropped_writes;
  bit running;
  int holding;
  bit read_busy;
  bit write_busy;
  bit [AXI_DATA_W-1:0] write_data[$];
  bit [AXI_STRB_W-1:0] write_strobe[$];

  // A field of +l2_slow, hex with 0x for addresses and up to nine decimal digits for cycles.
  // An empty field, a stray character or a longer one clears ok.
  function automatic logic [31:0] slow_field(input string text, input bit hex, inout bit ok);
    logic [35:0] value;
    int first;
    value = 0;
    first = hex ? 2 : 0;
    if (hex && (text.len() < 3 || text.substr(0, 1).tolower() != "0x")) ok = 0;
    if (text.len() <= first || text.len() - first > (hex ? 8 : 9)) ok = 0;
    for (int i = first; i < text.len() && ok; i++) begin
      byte c;
      int digit;
      c = text[i];
      digit = -1;
      if (c >= "0" && c <= "9") digit = int'(c - "0");
      else if (hex && c >= "a" && c <= "f") digit = int'(c - "a") + 10;
      else if (hex && c >= "A" && c <= "F") digit = int'(c - "A") + 10;
      if (digit < 0) ok = 0;
      else value = value * (hex ? 16 : 10) + 36'(digit);
    end
    return value[31:0];
  endfunction

  function automatic void slow_parse(input string text);
    string fields[$];
    int start;
    bit ok;
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ":") begin
        fields.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
    ok = fields.size() == 4;
    if (ok) begin
      slow_low  = slow_field(fields[0], 1, ok);
      slow_high = slow_field(fields[1], 1, ok);
      slow_min  = int'(slow_field(fields[2], 0, ok));
      slow_max  = int'(slow_field(fields[3], 0, ok));
    end
    if (!ok || slow_low >= slow_high || slow_min > slow_max)
      $fatal(1, "+l2_slow=%s: give LO:HI:MIN:MAX, LO below HI in hex with 0x and MIN to MAX cycles",
             text);
    slow_set = 1;
  endfunction

  initial begin
    int fixed;
    string line_text;
    string slow_text;
    void'($value$plusargs("l2_lat_min=%d", latency_min));
    void'($value$plusargs("l2_lat_max=%d", latency_max));
    if ($value$plusargs("l2_fixed=%d", fixed)) begin
      latency_min = fixed;
      latency_max = fixed;
    end
    void'($value$plusargs("l2_stall=%d", stall_percent));
    void'($value$plusargs("l2_rd_err=%d", read_error_at));
    void'($value$plusargs("l2_wr_err=%d", write_error_at));
    if ($value$plusargs("l2_rd_err_line=%s", line_text)) begin
      // The case loader reads the same option with strtoul, so only 0x-prefixed hex agrees
      if (line_text.len() < 3 || line_text.substr(0, 1).tolower() != "0x")
        $fatal(1, "+l2_rd_err_line=%s: give the address in hex with 0x", line_text);
      read_error_line = line_text.substr(2, line_text.len() - 1).atohex() & ~32'(LINE_BYTES - 1);
      read_error_line_set = 1;
    end
    void'($value$plusargs("l2_excl_fail=%d", exclusive_failures));
    if ($value$plusargs("l2_slow=%s", slow_text)) slow_parse(slow_text);
    else if ($test$plusargs("l2_slow")) $fatal(1, "+l2_slow: give LO:HI:MIN:MAX");
    decerr = $test$plusargs("l2_decerr");
    no_monitor = $test$plusargs("l2_no_monitor");
  end

  function automatic longint due_time();
    return now + longint'(latency_min + $urandom_range(0, latency_max - latency_min));
  endfunction

  function automatic longint read_due_time(input logic [31:0] addr);
    if (slow_set && addr >= slow_low && addr < slow_high)
      return now + longint'(slow_min + $urandom_range(0, slow_max - slow_min));
    return due_time();
  endfunction

  function automatic bit stall();
    return $urandom_range(0, 99) < stall_percent;
  endfunction

  function automatic logic [1:0] error_resp();
    return decerr ? RESP_DECERR : RESP_SLVERR;
  endfunction

  function automatic logic [31:0] beat_addr(input burst_t b);
    logic [31:0] bytes;
    bytes = 32'(1) << b.size;
    return ((b.addr / bytes) * bytes) + 32'(b.beat) * bytes;
  endfunction

  function automatic bit [AXI_DATA_W-1:0] read_beat(input logic [31:0] addr);
    bit [AXI_DATA_W-1:0] data;
    logic [31:0] base;
    base = addr & ~32'(BUS_BYTES - 1);
    for (int w = 0; w < BUS_BYTES / 4; w++) data[w*32+:32] = tb_l2_read32(int'(base + 4 * w));
    return data;
  endfunction

  // A write, a successful exclusive write included, ends every reservation on its bytes
  function automatic void clear_reservations(input logic [31:0] addr, input int bytes);
    for (int i = 0; i < IDS; i++) begin
      int span;
      span = (reservation[i].len + 1) << reservation[i].size;
      if (reservation[i].valid && addr < reservation[i].addr + 32'(span) &&
          reservation[i].addr < addr + 32'(bytes)) begin
        reservation[i].valid = 0;
      end
    end
  endfunction

  function automatic logic [1:0] perform_write(input burst_t b);
    bit exclusive_ok;
    int bytes;
    bytes = (b.len + 1) << b.size;
    exclusive_ok = 0;
    if (b.lock && !no_monitor) begin
      exclusive_ok = reservation[b.id].valid && reservation[b.id].addr == b.addr &&
                     reservation[b.id].len == b.len && reservation[b.id].size == b.size;
      if (exclusive_ok && exclusive_failures > 0) begin
        exclusive_failures--;
        exclusive_ok = 0;
      end
      reservation[b.id].valid = 0;
      if (!exclusive_ok) return RESP_OKAY;
    end
    for (int beat = 0; beat <= b.len; beat++) begin
      burst_t at;
      logic [31:0] base;
      at = b;
      at.beat = beat;
      base = beat_addr(at) & ~32'(BUS_BYTES - 1);
      for (int i = 0; i < BUS_BYTES; i++) begin
        if (write_strobe[beat][i])
          tb_l2_write8(int'(base + 32'(i)), int'(write_data[beat][i*8+:8]));
      end
    end
    clear_reservations(b.addr, bytes);
    return exclusive_ok ? RESP_EXOKAY : RESP_OKAY;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      // reset drops everything in flight, which is kept for the log at the first edge in reset
      if (running) begin
        dropped_reads  = reads.size();
        dropped_writes = outstanding_writes();
      end
      running = 0;
      reads.delete();
      writes.delete();
      responses.delete();
      write_data.delete();
      write_strobe.delete();
      for (int i = 0; i < IDS; i++) reservation[i].valid = 0;
      now = 0;
      holding = -1;
      arready <= 0;
      awready <= 0;
      wready  <= 0;
      rvalid  <= 0;
      bvalid  <= 0;
      rlast   <= 0;
    end else begin
      running = 1;
      now = now + 1;

      // read address
      if (arvalid && arready) begin
        burst_t b;
        b.id   = arid;
        b.addr = araddr;
        b.len  = int'(arlen);
        b.size = int'(arsize);
        b.lock = arlock;
        b.due  = read_due_time(araddr);
        b.beat = 0;
        read_count++;
        b.resp = (read_error_at != 0 && read_count == read_error_at) ? error_resp()
               : (read_error_line_set && (araddr & ~32'(LINE_BYTES - 1)) == read_error_line) ?
                 error_resp()
               : (arlock && !no_monitor) ? RESP_EXOKAY : RESP_OKAY;
        if (arburst != 2'b01) tb_error("L2: read burst type is not INCR");
        if (arlock && !no_monitor) begin
          reservation[arid].valid = 1;
          reservation[arid].addr  = araddr;
          reservation[arid].len   = int'(arlen);
          reservation[arid].size  = int'(arsize);
        end
        reads.push_back(b);
        if (reads.size() > max_outstanding) max_outstanding = reads.size();
        if (reads.size() > L1_MSHRS) tb_error("L2: more reads outstanding than the SM has MSHRs");
      end
      arready <= !stall() && reads.size() < 256;

      // read data: hold a stalled beat, else pick the oldest burst of a random ready ID
      read_busy = rvalid && !rready;
      if (rvalid && rready) begin
        reads[holding].beat++;
        if (reads[holding].beat > reads[holding].len) reads.delete(holding);
        holding = -1;
      end
      if (!read_busy) begin
        int candidates[$];
        // Block variables of a static process keep their value between cycles
        candidates.delete();
        for (int k = 0; k < reads.size(); k++) begin
          bit older_same_id;
          older_same_id = 0;
          for (int j = 0; j < k; j++) if (reads[j].id == reads[k].id) older_same_id = 1;
          if (!older_same_id && reads[k].due <= now) candidates.push_back(k);
        end
        if (candidates.size() > 0 && !stall()) begin
          holding = candidates[$urandom_range(0, candidates.size()-1)];
          rvalid <= 1;
          rid <= reads[holding].id;
          rdata <= read_beat(beat_addr(reads[holding]));
          rresp <= reads[holding].resp;
          rlast <= reads[holding].beat == reads[holding].len;
          // the SM treats OKAY to an exclusive read as a bus error too
          if (reads[holding].beat == 0 && (reads[holding].resp[1] || reads[holding].lock && no_monitor))
            tb_l2_bus_error(int'(reads[holding].addr));
        end else begin
          rvalid <= 0;
        end
      end

      // write address and data, one burst at a time in address order
      if (awvalid && awready) begin
        burst_t b;
        b.id   = awid;
        b.addr = awaddr;
        b.len  = int'(awlen);
        b.size = int'(awsize);
        b.lock = awlock;
        b.beat = 0;
        b.due  = 0;
        b.resp = RESP_OKAY;
        if (awburst != 2'b01) tb_error("L2: write burst type is not INCR");
        writes.push_back(b);
      end
      awready <= !stall() && writes.size() < 16;
      if (wvalid && wready) begin
        if (writes.size() == 0) begin
          tb_error("L2: write data accepted with no write address");
        end else begin
          write_data.push_back(wdata);
          write_strobe.push_back(wstrb);
          if (wlast != (writes[0].beat == writes[0].len))
            tb_error("L2: WLAST does not match AWLEN");
          if (wlast || writes[0].beat == writes[0].len) begin
            bresp_t r;
            write_count++;
            r.id   = writes[0].id;
            r.addr = writes[0].addr;
            r.due  = due_time();
            r.resp = perform_write(writes[0]);
            write_data.delete();
            write_strobe.delete();
            if (write_error_at != 0 && write_count == write_error_at) r.resp = error_resp();
            responses.push_back(r);
            void'(writes.pop_front());
          end else begin
            writes[0].beat++;
          end
        end
      end
      wready <= !stall() && writes.size() > 0;

      // write responses, in order per ID
      write_busy = bvalid && !bready;
      if (!write_busy) begin
        int pick;
        pick = -1;
        if (!stall()) begin
          for (int k = 0; k < responses.size() && pick < 0; k++) begin
            bit older_same_id;
            older_same_id = 0;
            for (int j = 0; j < k; j++) if (responses[j].id == responses[k].id) older_same_id = 1;
            if (!older_same_id && responses[k].due <= now) pick = k;
          end
        end
        if (pick >= 0) begin
          bvalid <= 1;
          bid <= responses[pick].id;
          bresp <= responses[pick].resp;
          if (responses[pick].resp[1]) tb_l2_bus_error(int'(responses[pick].addr));
          responses.delete(pick);
        end else begin
          bvalid <= 0;
        end
      end
    end
  end

  function automatic int outstanding_reads();
    return reads.size();
  endfunction

  // Write bursts taken on AW whose B response has not been taken
  function automatic int outstanding_writes();
    return writes.size() + responses.size() + int'(bvalid);
  endfunction

endmodule
