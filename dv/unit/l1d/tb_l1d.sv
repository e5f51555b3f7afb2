// L1 data cache testbench: behavioral AXI4 slave, reference memory, directed and random traffic
module tb_l1d;
  import aby_pkg::*;

  localparam int unsigned SETS = L1_BYTES / (LINE_BYTES * L1_WAYS);
  localparam logic [LINE_ADDR_W-1:0] BASE_LINE = LINE_ADDR_W'(32'h1000_0000 >> LINE_OFF_W);
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] EXOKAY = 2'b01;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam int unsigned TAGS = 1 << DMEM_TAG_W;
  // Lines read at once in the tests that need some to find no fill buffer
  localparam int unsigned BURST_LINES = 2 * L1_FILL_BUFFERS;

  logic clk;
  logic rst_n;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // AXI wires
  logic awvalid;
  logic awready;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bvalid;
  logic bready;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic arvalid;
  logic arready;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arlock;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic rvalid;
  logic rready;
  logic [AXI_ID_W-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;

  aby_ctx_if ctx ();
  aby_dmem_if dmem ();
  aby_dmem_if tbd ();
  aby_dmem_if lsud ();
  aby_ifill_if ifill ();
  aby_count_if count ();
  aby_fault_if fault ();

  aby_l1d dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axi_awvalid (awvalid),
    .m_axi_awready (awready),
    .m_axi_awid    (awid),
    .m_axi_awaddr  (awaddr),
    .m_axi_awlen   (awlen),
    .m_axi_awsize  (awsize),
    .m_axi_awburst (awburst),
    .m_axi_awlock  (awlock),
    .m_axi_awcache (awcache),
    .m_axi_awprot  (awprot),
    .m_axi_wvalid  (wvalid),
    .m_axi_wready  (wready),
    .m_axi_wdata   (wdata),
    .m_axi_wstrb   (wstrb),
    .m_axi_wlast   (wlast),
    .m_axi_bvalid  (bvalid),
    .m_axi_bready  (bready),
    .m_axi_bid     (bid),
    .m_axi_bresp   (bresp),
    .m_axi_arvalid (arvalid),
    .m_axi_arready (arready),
    .m_axi_arid    (arid),
    .m_axi_araddr  (araddr),
    .m_axi_arlen   (arlen),
    .m_axi_arsize  (arsize),
    .m_axi_arburst (arburst),
    .m_axi_arlock  (arlock),
    .m_axi_arcache (arcache),
    .m_axi_arprot  (arprot),
    .m_axi_rvalid  (rvalid),
    .m_axi_rready  (rready),
    .m_axi_rid     (rid),
    .m_axi_rdata   (rdata),
    .m_axi_rresp   (rresp),
    .m_axi_rlast   (rlast),
    .ctx           (ctx.l1d),
    .dmem          (dmem.l1d),
    .ifill         (ifill.l1d),
    .count         (count.l1d),
    .fault         (fault.src)
  );

  // The L1 takes requests from the test tasks, or from a load-store unit for the kill test
  bit lsu_mode;

  always_comb begin
    if (lsu_mode) begin
      dmem.req_valid = lsud.req_valid;
      dmem.req_kind = lsud.req_kind;
      dmem.req_op = lsud.req_op;
      dmem.req_warp = lsud.req_warp;
      dmem.req_tag = lsud.req_tag;
      dmem.req_line = lsud.req_line;
      dmem.req_mask = lsud.req_mask;
      dmem.req_offset = lsud.req_offset;
      dmem.req_data = lsud.req_data;
      dmem.req_data2 = lsud.req_data2;
      dmem.resp_ready = lsud.resp_ready;
    end else begin
      dmem.req_valid = tbd.req_valid;
      dmem.req_kind = tbd.req_kind;
      dmem.req_op = tbd.req_op;
      dmem.req_warp = tbd.req_warp;
      dmem.req_tag = tbd.req_tag;
      dmem.req_line = tbd.req_line;
      dmem.req_mask = tbd.req_mask;
      dmem.req_offset = tbd.req_offset;
      dmem.req_data = tbd.req_data;
      dmem.req_data2 = tbd.req_data2;
      dmem.resp_ready = tbd.resp_ready;
    end
    tbd.req_ready = !lsu_mode && dmem.req_ready;
    tbd.resp_valid = !lsu_mode && dmem.resp_valid;
    tbd.miss_valid = !lsu_mode && dmem.miss_valid;
    lsud.req_ready = lsu_mode && dmem.req_ready;
    lsud.resp_valid = lsu_mode && dmem.resp_valid;
    lsud.miss_valid = lsu_mode && dmem.miss_valid;
    tbd.resp_tag = dmem.resp_tag;
    tbd.resp_mask = dmem.resp_mask;
    tbd.resp_data = dmem.resp_data;
    tbd.resp_err = dmem.resp_err;
    tbd.miss_tag = dmem.miss_tag;
    lsud.resp_tag = dmem.resp_tag;
    lsud.resp_mask = dmem.resp_mask;
    lsud.resp_data = dmem.resp_data;
    lsud.resp_err = dmem.resp_err;
    lsud.miss_tag = dmem.miss_tag;
  end

  aby_exec_if exec ();
  aby_wb_if wb ();

  // Write-back stand-in: a long-latency completion comes back the cycle after its handshake
  always @(posedge clk) begin
    wb.retire_long <= rst_n && wb.valid && wb.ready && wb.last && wb.long_done;
    wb.retire_warp <= wb.warp;
  end

  aby_mrfwr_if mrfwr ();
  aby_lsu_sched_if sched ();
  aby_fault_if lsu_fault ();
  aby_count_if lsu_count ();

  aby_lsu u_lsu (
    .clk   (clk),
    .rst_n (rst_n),
    .ctx   (ctx.unit),
    .exec  (exec.unit),
    .wb    (wb.unit),
    .mrfwr (mrfwr.src),
    .dmem  (lsud.lsu),
    .sched (sched.lsu),
    .fault (lsu_fault.src),
    .count (lsu_count.lsu)
  );

  int unsigned errors;
  bit trace;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (arvalid && arready) $display("%0d AR id %0d addr %h lock %0d", cycle, arid, araddr, arlock);
      if (rvalid && rready) $display("%0d R id %0d last %0d resp %0d", cycle, rid, rlast, rresp);
      if (awvalid && awready) $display("%0d AW id %0d addr %h lock %0d", cycle, awid, awaddr, awlock);
      if (bvalid && bready) $display("%0d B id %0d resp %0d", cycle, bid, bresp);
      if (dmem.req_valid && dmem.req_ready) $display("%0d REQ %s tag %0d line %h", cycle, dmem.req_kind.name(), dmem.req_tag, dmem.req_line);
      if (dmem.resp_valid && dmem.resp_ready) $display("%0d RESP tag %0d err %0d", cycle, dmem.resp_tag, dmem.resp_err);
    end
  end

  // Loop bounds held in variables, so the testbench loops are not unrolled at every call
  int unsigned n_threads = THREADS;
  int unsigned n_words = LINE_WORDS;
  int unsigned n_strobes = AXI_STRB_W;
  int unsigned n_beat_words = AXI_DATA_W / 32;
  int unsigned n_ids = 64;

  task automatic fail(string msg);
    errors++;
    $display("ERROR @%0d: %s", cycle, msg);
    if (errors > 10) $fatal(1, "too many errors");
  endtask

  // ---------------------------------------------------------------------
  // Slave configuration
  // ---------------------------------------------------------------------
  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned ready_pct;
  int unsigned rvalid_pct;
  int unsigned exfail_pct;
  int unsigned exfail_every;
  int unsigned excl_delay_max;
  bit aim_fail_b;
  int unsigned interleave_pct;
  bit no_monitor;
  bit err_line_enable;
  logic [LINE_ADDR_W-1:0] err_line;

  // L2 memory, words by address, a hash of the address until written
  word_t l2_mem[int unsigned];

  function automatic word_t initial_word(int unsigned addr);
    return (addr * 32'h9E37_79B1) ^ 32'h5A5A_0F0F;
  endfunction

  function automatic word_t l2_read(int unsigned addr);
    return l2_mem.exists(addr) ? l2_mem[addr] : initial_word(addr);
  endfunction

  // ---------------------------------------------------------------------
  // Read side: AR into a pool, R beats from any due read, interleaved
  // ---------------------------------------------------------------------
  // One read per ID, since every ID belongs to one MSHR
  bit rd_busy[64];
  int unsigned rd_addr[64];
  bit rd_lock[64];
  int unsigned rd_beat[64];
  longint unsigned rd_due[64];
  bit monitor_valid[64];
  int unsigned monitor_line[64];
  int unsigned reads_outstanding;
  int unsigned max_outstanding;
  int unsigned r_current;

  function automatic logic [1:0] read_resp(int unsigned id);
    if (err_line_enable && (rd_addr[id] >> LINE_OFF_W) == int'(err_line)) return SLVERR;
    if (rd_lock[id]) return no_monitor ? OKAY : EXOKAY;
    return OKAY;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid <= 1'b0;
      reads_outstanding = 0;
      for (int i = 0; i < n_ids; i++) begin
        rd_busy[i] = 1'b0;
        monitor_valid[i] = 1'b0;
      end
    end else begin
      // AR
      if (arvalid && arready) begin
        if (arlen != 8'd3 || arsize != 3'd5 || arburst != 2'b01) fail("AR burst shape");
        if (rd_busy[arid]) fail($sformatf("AR reuses busy ID %0d", arid));
        rd_busy[arid] = 1'b1;
        rd_addr[arid] = araddr;
        rd_lock[arid] = arlock;
        rd_beat[arid] = 0;
        rd_due[arid] = cycle + $urandom_range(lat_max, lat_min);
        if (arlock && !no_monitor) begin
          monitor_valid[arid] = 1'b1;
          monitor_line[arid] = araddr >> LINE_OFF_W;
        end
        reads_outstanding++;
        if (reads_outstanding > max_outstanding) max_outstanding = reads_outstanding;
        if (reads_outstanding > L1_MSHRS) fail("more reads outstanding than MSHRs");
      end
      arready <= ($urandom_range(99) < ready_pct);

      // R: hold a beat until taken, then pick any due read, so IDs interleave
      if (rvalid && rready) begin
        rd_beat[r_current] = rd_beat[r_current] + 1;
        if (rd_beat[r_current] == AXI_BEATS_PER_LINE) begin
          rd_busy[r_current] = 1'b0;
          reads_outstanding--;
        end
      end
      if (!rvalid || rready) begin
        int unsigned due[$];
        due.delete();
        rvalid <= 1'b0;
        for (int i = 0; i < n_ids; i++) if (rd_busy[i] && rd_due[i] <= cycle) due.push_back(i);
        if (due.size() != 0 && $urandom_range(99) < rvalid_pct) begin
          // Stay on the same burst unless this beat interleaves another ID
          if (!(rd_busy[r_current] && rd_due[r_current] <= cycle && $urandom_range(99) >= interleave_pct)) begin
            r_current = due[$urandom_range(due.size() - 1)];
          end
          rvalid <= 1'b1;
          rid <= AXI_ID_W'(r_current);
          rresp <= read_resp(r_current);
          rlast <= (rd_beat[r_current] == AXI_BEATS_PER_LINE - 1);
          // Whole-vector assignment, because Verilator drops non-blocking writes in loops with variable bounds
          begin
            logic [AXI_DATA_W-1:0] beat_data;
            for (int w = 0; w < n_beat_words; w++) begin
              beat_data[w*32+:32] = l2_read(rd_addr[r_current] + rd_beat[r_current] * 32 + w * 4);
            end
            rdata <= beat_data;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Write side: AW and W paired in order, B after a delay in order
  // ---------------------------------------------------------------------
  typedef struct {
    logic [AXI_ID_W-1:0] id;
    int unsigned addr;
    bit lock;
  } aw_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    logic [1:0] resp;
    longint unsigned due;
  } b_t;

  typedef struct {
    aw_t aw;
    logic [AXI_DATA_W-1:0] data[AXI_BEATS_PER_LINE];
    logic [AXI_STRB_W-1:0] strobe[AXI_BEATS_PER_LINE];
    longint unsigned due;
  } write_t;

  aw_t aws[$];
  logic [AXI_DATA_W-1:0] w_beats[$];
  logic [AXI_STRB_W-1:0] w_strobes[$];
  int unsigned w_bursts;
  b_t bs[$];
  write_t held_writes[$];
  int unsigned exclusive_fails;
  int unsigned exclusive_writes;
  int unsigned writes_overtaken;

  // Exclusive writes may be held back while later stores go ahead, as an L2
  // that orders writes only within an ID is allowed to do
  task automatic take_write();
    write_t wr;
    wr.aw = aws.pop_front();
    for (int b = 0; b < AXI_BEATS_PER_LINE; b++) begin
      wr.data[b] = w_beats.pop_front();
      wr.strobe[b] = w_strobes.pop_front();
    end
    if (wr.aw.lock && excl_delay_max != 0) begin
      wr.due = cycle + $urandom_range(excl_delay_max, 1);
      held_writes.push_back(wr);
    end else begin
      if (held_writes.size() != 0) writes_overtaken++;
      apply_write(wr);
    end
  endtask

  task automatic apply_write(write_t wr);
    aw_t aw;
    logic [1:0] resp;
    int unsigned line;
    bit do_write;
    bit forced_fail;
    aw = wr.aw;
    line = aw.addr >> LINE_OFF_W;
    resp = OKAY;
    do_write = 1'b1;
    if (aw.lock) begin
      exclusive_writes++;
      forced_fail = (exfail_every != 0) && (exclusive_writes % exfail_every == 0);
      if (!no_monitor && monitor_valid[aw.id] && monitor_line[aw.id] == line
          && $urandom_range(99) >= exfail_pct && !forced_fail) begin
        resp = EXOKAY;
      end else begin
        do_write = 1'b0;
        exclusive_fails++;
      end
      monitor_valid[aw.id] = 1'b0;
    end
    if (err_line_enable && line == int'(err_line)) begin
      resp = SLVERR;
      do_write = 1'b0;
    end
    for (int b = 0; b < AXI_BEATS_PER_LINE; b++) begin
      logic [AXI_DATA_W-1:0] d;
      logic [AXI_STRB_W-1:0] s;
      d = wr.data[b];
      s = wr.strobe[b];
      if (do_write) begin
        for (int k = 0; k < n_strobes; k++) begin
          if (s[k]) begin
            int unsigned a;
            word_t v;
            a = aw.addr + b * 32 + (k & ~3);
            v = l2_read(a);
            v[(k%4)*8+:8] = d[k*8+:8];
            l2_mem[a] = v;
          end
        end
      end
    end
    if (do_write) begin
      for (int i = 0; i < n_ids; i++) begin
        if (monitor_valid[i] && monitor_line[i] == line) monitor_valid[i] = 1'b0;
      end
    end
    bs.push_back('{id: aw.id, resp: resp, due: cycle + $urandom_range(lat_max / 2 + 1, 1)});
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      aws.delete();
      w_beats.delete();
      w_strobes.delete();
      bs.delete();
      held_writes.delete();
      w_bursts = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        if (awlen != 8'd3 || awsize != 3'd5 || awburst != 2'b01) fail("AW burst shape");
        if (!awlock && awid != AXI_STORE_ID) fail("store on a non-store AWID");
        aws.push_back('{id: awid, addr: awaddr, lock: awlock});
      end
      if (wvalid && wready) begin
        w_beats.push_back(wdata);
        w_strobes.push_back(wstrb);
        if (wlast) begin
          w_bursts++;
          if (w_beats.size() % AXI_BEATS_PER_LINE != 0) fail("WLAST on the wrong beat");
        end
      end
      while (aws.size() != 0 && w_bursts != 0) begin
        w_bursts--;
        take_write();
      end
      for (int i = 0; i < held_writes.size(); i++) begin
        if (held_writes[i].due <= cycle) begin
          apply_write(held_writes[i]);
          held_writes.delete(i);
          i--;
        end
      end
      awready <= ($urandom_range(99) < ready_pct);
      wready <= ($urandom_range(99) < ready_pct);

      if (bvalid && bready) begin
        void'(bs.pop_front());
      end
      if (bs.size() != 0 && bs[0].due <= cycle && $urandom_range(99) < ready_pct
          && !(aim_fail_b && bs[0].id != AXI_STORE_ID && bs[0].resp == OKAY && !dut.u_atomic.respond_found
               && cycle < bs[0].due + 200)) begin
        bvalid <= 1'b1;
        bid <= bs[0].id;
        bresp <= bs[0].resp;
      end else if (!(bvalid && !bready)) begin
        bvalid <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Reference memory and request side
  // ---------------------------------------------------------------------
  word_t ref_mem[int unsigned];

  function automatic word_t ref_read(int unsigned addr);
    return ref_mem.exists(addr) ? ref_mem[addr] : initial_word(addr);
  endfunction

  typedef struct {
    bit busy;
    dmem_kind_e kind;
    logic [LINE_ADDR_W-1:0] line;
    mask_t mask;
    word_t want[THREADS];
    bit expect_err;
    longint unsigned sent;
  } tag_t;

  tag_t tags[TAGS];
  int unsigned outstanding;
  int unsigned resp_ready_pct;
  longint unsigned bytes_returned;
  bit stream_measure;
  int unsigned stream_lines;
  longint unsigned stream_first;
  longint unsigned stream_last;
  int unsigned stream_r_stalls;
  int unsigned stream_r_beats;
  int unsigned stream_direct_beats;
  int unsigned loads_done;
  int unsigned bus_errors;
  int unsigned store_faults;
  int unsigned hits;
  int unsigned misses;

  function automatic word_t amo(lsu_op_e op, word_t old, word_t a, word_t b);
    case (op)
      LSU_AMOSWAP: return a;
      LSU_AMOADD: return old + a;
      LSU_AMOXOR: return old ^ a;
      LSU_AMOAND: return old & a;
      LSU_AMOOR: return old | a;
      LSU_AMOMIN: return ($signed(old) < $signed(a)) ? old : a;
      LSU_AMOMAX: return ($signed(old) > $signed(a)) ? old : a;
      LSU_AMOMINU: return (old < a) ? old : a;
      LSU_AMOMAXU: return (old > a) ? old : a;
      LSU_AMOCAS: return (old == a) ? b : old;
      default: return old;
    endcase
  endfunction

  // Request fields prepared by the tests
  dmem_kind_e q_kind;
  lsu_op_e q_op;
  logic [LINE_ADDR_W-1:0] q_line;
  mask_t q_mask;
  logic [THREADS-1:0][LINE_OFF_W-1:0] q_offset;
  warp_data_t q_data;
  warp_data_t q_data2;
  int unsigned q_warp;

  int unsigned request_serial;
  int unsigned last_tag;

  // Send one request and record what it must return
  task automatic send();
    int t;
    t = -1;
    while (t < 0) begin
      for (int i = 0; i < TAGS; i++) begin
        if (!tags[i].busy) begin
          t = i;
          break;
        end
      end
      if (t < 0) @(posedge clk);
    end
    // Driven between clock edges, so the request and its acceptance never race
    @(negedge clk);
    request_serial++;
    tbd.req_valid = 1'b1;
    tbd.req_kind = q_kind;
    tbd.req_op = q_op;
    tbd.req_warp = warp_t'(q_warp);
    tbd.req_tag = DMEM_TAG_W'(t);
    tbd.req_line = q_line;
    tbd.req_mask = q_mask;
    tbd.req_offset = q_offset;
    tbd.req_data = q_data;
    tbd.req_data2 = q_data2;
    @(posedge clk);
    begin
      longint unsigned wait_start;
      wait_start = cycle;
      while (!tbd.req_ready) begin
        @(posedge clk);
        if (cycle - wait_start > 20000) begin
          $display("stuck: hit %0d merge %0d completing %0d write_pending %0d free %0d victim %0d hit_set_pending %0d atomic_slot_free %0d wq_full %0d",
                   dut.req_hit, dut.req_merge, dut.req_completing, dut.req_write_pending, dut.free_found,
                   dut.victim_found, dut.hit_set_pending, dut.atomic_slot_free, dut.wq_full);
          $fatal(1, "request never accepted");
        end
      end
    end
    // Drop valid at the next negedge unless another request has been posted by then
    fork
      begin
        int unsigned serial;
        serial = request_serial;
        @(negedge clk);
        if (request_serial == serial) tbd.req_valid = 1'b0;
      end
    join_none

    // Accepted in this cycle: apply it to the reference in program order
    last_tag = t;
    tags[t].kind = q_kind;
    tags[t].line = q_line;
    tags[t].mask = (q_kind == DMEM_FENCE) ? '0 : q_mask;
    tags[t].expect_err = err_line_enable && (q_line == err_line);
    tags[t].sent = cycle;
    for (int l = 0; l < n_threads; l++) begin
      int unsigned a;
      a = {q_line, q_offset[l][LINE_OFF_W-1:2], 2'b00};
      if (!q_mask[l]) continue;
      case (q_kind)
        DMEM_LOAD: tags[t].want[l] = ref_read(a);
        DMEM_STORE: begin
          word_t v;
          v = ref_read(a);
          case (q_op)
            LSU_SB: v[q_offset[l][1:0]*8+:8] = q_data[l][7:0];
            LSU_SH: v[q_offset[l][1]*16+:16] = q_data[l][15:0];
            default: v = q_data[l];
          endcase
          if (!tags[t].expect_err) ref_mem[a] = v;
        end
        DMEM_ATOMIC: begin
          tags[t].want[l] = ref_read(a);
          if (no_monitor) tags[t].expect_err = 1'b1;
          if (!tags[t].expect_err) ref_mem[a] = amo(q_op, ref_read(a), q_data[l], q_data2[l]);
        end
        default: ;
      endcase
    end
    if (q_kind != DMEM_STORE) begin
      tags[t].busy = 1'b1;
      outstanding++;
    end
  endtask

  // Responses
  always @(posedge clk) begin
    if (!rst_n) begin
      tbd.resp_ready <= 1'b0;
    end else begin
      if (tbd.resp_valid && tbd.resp_ready) begin
        int t;
        t = tbd.resp_tag;
        if (!tags[t].busy) begin
          fail($sformatf("response for idle tag %0d", t));
        end else begin
          if (tbd.resp_mask != tags[t].mask) fail($sformatf("tag %0d mask %h, expected %h", t, tbd.resp_mask, tags[t].mask));
          if (tbd.resp_err != tags[t].expect_err) fail($sformatf("tag %0d err %0d, expected %0d", t, tbd.resp_err, tags[t].expect_err));
          if (tbd.resp_err) bus_errors++;
          if (!tags[t].expect_err) begin
            for (int l = 0; l < n_threads; l++) begin
              if (tags[t].mask[l] && tbd.resp_data[l] !== tags[t].want[l]) begin
                fail($sformatf("tag %0d lane %0d data %h, expected %h", t, l, tbd.resp_data[l], tags[t].want[l]));
              end
            end
          end
          if (tags[t].kind == DMEM_ATOMIC && exclusive_line_writes.exists(int'(tags[t].line))
              && exclusive_line_writes[int'(tags[t].line)] != 0) begin
            fail($sformatf("tag %0d atomic answered with its exclusive write to line %h unacknowledged", t, tags[t].line));
          end
          // A fence waits for every older write, and an atomic's write is acknowledged
          // before its old values are returned
          if (tags[t].kind == DMEM_FENCE) begin
            foreach (tags[o]) begin
              if (tags[o].busy && tags[o].kind == DMEM_ATOMIC && tags[o].sent < tags[t].sent) begin
                fail($sformatf("fence tag %0d answered before the older atomic tag %0d", t, o));
              end
            end
          end
          if (tags[t].kind == DMEM_LOAD) begin
            loads_done++;
            bytes_returned += 4 * $countones(tags[t].mask);
            if (stream_measure) begin
              if (stream_lines == 0) stream_first = cycle;
              stream_last = cycle;
              stream_lines++;
            end
          end
          tags[t].busy = 1'b0;
          outstanding--;
        end
      end
      tbd.resp_ready <= ($urandom_range(99) < resp_ready_pct);
      hits += count.l1_hits;
      if (fault.valid) begin
        store_faults++;
        if (fault.cause != FAULT_BUS || fault.warp_valid) fail("write fault is not a bus error without a warp");
      end
      misses += count.l1_misses;
    end
  end

  // Streaming probes: responses after the first, and R cycles lost to the L1
  always @(posedge clk) begin
    if (rst_n && stream_measure) begin
      if (rvalid && !rready) stream_r_stalls++;
      if (rvalid && rready) stream_r_beats++;
      if (dut.r_direct) stream_direct_beats++;
    end
  end

  // Accept-rate probe: requests taken and cycles from the first to the last
  bit accept_measure;
  int unsigned accept_count;
  longint unsigned accept_first;
  longint unsigned accept_last;

  always @(posedge clk) begin
    if (rst_n && accept_measure && dmem.req_valid && dmem.req_ready) begin
      if (accept_count == 0) accept_first = cycle;
      accept_last = cycle;
      accept_count++;
    end
  end

  function automatic real accept_rate();
    if (accept_count < 2) return 0.0;
    return real'(accept_count - 1) / real'(accept_last - accept_first);
  endfunction

  task automatic accept_start();
    accept_count = 0;
    accept_measure = 1'b1;
  endtask

  // Exclusive writes on the bus per line, from AW to B, for the check that an
  // atomic is only answered once every write of its line has its response
  int unsigned exclusive_line_writes[int unsigned];
  int unsigned exclusive_id_line[64];

  always @(posedge clk) begin
    if (!rst_n) begin
      exclusive_line_writes.delete();
    end else begin
      if (awvalid && awready && awlock) begin
        exclusive_id_line[awid] = awaddr >> LINE_OFF_W;
        if (!exclusive_line_writes.exists(awaddr >> LINE_OFF_W)) exclusive_line_writes[awaddr >> LINE_OFF_W] = 0;
        exclusive_line_writes[awaddr >> LINE_OFF_W]++;
      end
      if (bvalid && bready && bid != AXI_STORE_ID) begin
        exclusive_line_writes[exclusive_id_line[bid]]--;
      end
    end
  end

  // Cases the same-line tests must reach: a store, fence or atomic while its
  // line still has beats in the direct queue (the store after the line's last
  // beat has arrived), a younger request of an atomic's line, and a failed
  // exclusive write while another slot returns its old values
  int unsigned cover_store_queued;
  int unsigned cover_fence_queued;
  int unsigned cover_atomic_queued;
  int unsigned cover_behind_atomic;
  int unsigned cover_fail_respond;
  bit spin_measure;
  int unsigned targets_found;
  int unsigned spin_cycles;
  int unsigned spin_read_cycles;

  always @(posedge clk) begin
    if (rst_n) begin
      bit queued_line;
      bit queued_after_last;
      bit queued_any;
      queued_line = 1'b0;
      queued_after_last = 1'b0;
      queued_any = 1'b0;
      for (int e = 0; e < 8; e++) begin
        if (dut.u_fill.direct_valid[e]) begin
          int unsigned m;
          m = dut.u_fill.direct_entry_mshr[e];
          queued_any = 1'b1;
          if (dut.mshr_line[m] == dmem.req_line) begin
            queued_line = 1'b1;
            if (!dut.u_mshr.mshr_open[m]) queued_after_last = 1'b1;
          end
        end
      end
      if (dmem.req_valid && dmem.req_kind == DMEM_STORE && queued_after_last) cover_store_queued++;
      if (dut.accept_fence && queued_any) cover_fence_queued++;
      if (dut.accept_atomic && queued_line) cover_atomic_queued++;
      if (dmem.req_valid && dmem.req_kind != DMEM_FENCE && dut.req_atomic_line) cover_behind_atomic++;
      if (dut.atomic_read_again && dut.u_atomic.respond_found) cover_fail_respond++;
      if (spin_measure) begin
        spin_cycles++;
        if (dut.reader_wants_array) spin_read_cycles++;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus helpers
  // ---------------------------------------------------------------------
  function automatic logic [LINE_ADDR_W-1:0] pool_line(int unsigned k);
    // Six lines in each of two sets, so ways run out and get reserved
    return BASE_LINE + LINE_ADDR_W'((k % 2) + SETS * (k / 2));
  endfunction

  task automatic fill_lanes(lsu_op_e op, int unsigned lanes_pct, bit same_word);
    int unsigned size;
    int unsigned word;
    size = (op == LSU_SB) ? 1 : (op == LSU_SH) ? 2 : 4;
    word = $urandom_range(LINE_WORDS - 1);
    q_mask = '0;
    for (int l = 0; l < n_threads; l++) begin
      q_mask[l] = ($urandom_range(99) < lanes_pct);
      if (same_word) begin
        q_offset[l] = LINE_OFF_W'(word * 4 + (($urandom_range(3) / size) * size));
      end else begin
        q_offset[l] = LINE_OFF_W'($urandom_range(LINE_BYTES / size - 1) * size);
      end
      q_data[l] = $urandom();
      q_data2[l] = $urandom();
    end
    if (q_mask == '0) q_mask[$urandom_range(THREADS - 1)] = 1'b1;
  endtask

  task automatic load_line(logic [LINE_ADDR_W-1:0] line);
    q_kind = DMEM_LOAD;
    q_op = LSU_LW;
    q_line = line;
    fill_lanes(LSU_LW, 100, 1'b0);
    send();
  endtask

  task automatic full_line_load(logic [LINE_ADDR_W-1:0] line);
    q_kind = DMEM_LOAD;
    q_op = LSU_LW;
    q_line = line;
    q_mask = '1;
    for (int l = 0; l < n_threads; l++) q_offset[l] = LINE_OFF_W'(l * 4);
    send();
  endtask

  task automatic store_word(logic [LINE_ADDR_W-1:0] line, int unsigned word, word_t value);
    q_kind = DMEM_STORE;
    q_op = LSU_SW;
    q_line = line;
    q_mask = '0;
    q_mask[0] = 1'b1;
    q_offset[0] = LINE_OFF_W'(word * 4);
    q_data[0] = value;
    send();
  endtask

  task automatic load_word(logic [LINE_ADDR_W-1:0] line, int unsigned word);
    q_kind = DMEM_LOAD;
    q_op = LSU_LW;
    q_line = line;
    q_mask = '0;
    q_mask[3] = 1'b1;
    q_offset[3] = LINE_OFF_W'(word * 4);
    send();
  endtask

  task automatic cas_word(logic [LINE_ADDR_W-1:0] line, int unsigned word, word_t compare, word_t value);
    q_kind = DMEM_ATOMIC;
    q_op = LSU_AMOCAS;
    q_line = line;
    q_mask = '0;
    q_mask[0] = 1'b1;
    q_offset[0] = LINE_OFF_W'(word * 4);
    q_data[0] = compare;
    q_data2[0] = value;
    send();
  endtask

  task automatic fence();
    q_kind = DMEM_FENCE;
    q_op = LSU_FENCE;
    q_mask = '0;
    send();
  endtask

  task automatic atomic(lsu_op_e op, logic [LINE_ADDR_W-1:0] line, bit same_word);
    q_kind = DMEM_ATOMIC;
    q_op = op;
    q_line = line;
    fill_lanes(LSU_SW, 50, same_word);
    if (op == LSU_AMOCAS) begin
      for (int l = 0; l < n_threads; l++) begin
        if ($urandom_range(1)) q_data[l] = ref_read({q_line, q_offset[l][LINE_OFF_W-1:2], 2'b00});
      end
    end
    send();
  endtask

  task automatic random_request(int unsigned lines);
    int unsigned pick;
    lsu_op_e ops[] = '{LSU_AMOSWAP, LSU_AMOADD, LSU_AMOXOR, LSU_AMOAND, LSU_AMOOR,
                       LSU_AMOMIN, LSU_AMOMAX, LSU_AMOMINU, LSU_AMOMAXU, LSU_AMOCAS};
    pick = $urandom_range(99);
    q_line = pool_line($urandom_range(lines - 1));
    if (pick < 50) begin
      q_kind = DMEM_LOAD;
      q_op = LSU_LW;
      fill_lanes(LSU_LW, $urandom_range(100), $urandom_range(1));
    end else if (pick < 85) begin
      q_kind = DMEM_STORE;
      q_op = (pick < 75) ? LSU_SW : (pick < 80) ? LSU_SH : LSU_SB;
      fill_lanes(q_op, $urandom_range(100), $urandom_range(1));
    end else if (pick < 95) begin
      atomic(ops[$urandom_range(ops.size() - 1)], q_line, $urandom_range(1));
      return;
    end else begin
      fence();
      return;
    end
    send();
  endtask

  task automatic drain(int unsigned limit);
    longint unsigned start;
    start = cycle;
    // The last request is only seen by the L1 at the next edge
    repeat (2) @(posedge clk);
    while (outstanding != 0 || ctx.l1_writes_pending) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("drain timeout with %0d outstanding", outstanding));
        foreach (tags[i]) if (tags[i].busy) $display("  tag %0d kind %s sent @%0d", i, tags[i].kind.name(), tags[i].sent);
        $fatal(1, "hang");
      end
    end
  endtask

  task automatic compare_memory(string phase);
    int unsigned checked;
    checked = 0;
    foreach (ref_mem[a]) begin
      if (err_line_enable && (a >> LINE_OFF_W) == int'(err_line)) continue;
      checked++;
      if (l2_read(a) !== ref_mem[a]) begin
        fail($sformatf("%s: memory %h is %h, expected %h", phase, a, l2_read(a), ref_mem[a]));
      end
    end
    $display("%s: %0d written words match the reference", phase, checked);
  endtask

  task automatic set_slave(int unsigned min_lat, int unsigned max_lat, int unsigned ready, int unsigned rv);
    lat_min = min_lat;
    lat_max = max_lat;
    ready_pct = ready;
    rvalid_pct = rv;
  endtask

  task automatic do_reset();
    rst_n <= 1'b0;
    tbd.req_valid = 1'b0;
    repeat (4) @(posedge clk);
    foreach (tags[i]) tags[i].busy = 1'b0;
    outstanding = 0;
    ref_mem = l2_mem;
    rst_n <= 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Load-store unit in front of the L1, for the kill test
  // ---------------------------------------------------------------------
  localparam int unsigned KILL_WARP = 3;
  localparam int unsigned LIVE_WARP = 5;
  int unsigned lsu_requests;
  int unsigned lsu_responses;
  int unsigned killed_writes;
  int unsigned live_completions;
  warp_data_t live_data;
  mask_t live_mask;
  seq_t lsu_seq;

  always @(posedge clk) begin
    if (rst_n && lsu_mode) begin
      if (dmem.req_valid && dmem.req_ready) lsu_requests++;
      if (dmem.resp_valid && dmem.resp_ready) lsu_responses++;
      if (mrfwr.valid && mrfwr.ready) begin
        if (mrfwr.warp == warp_t'(KILL_WARP)) begin
          killed_writes++;
        end else begin
          for (int l = 0; l < LANES; l++) begin
            if (mrfwr.mask[l]) begin
              live_data[int'(mrfwr.beat)*LANES+l] = mrfwr.data[l];
              live_mask[int'(mrfwr.beat)*LANES+l] = 1'b1;
            end
          end
        end
      end
      // A load served by one line returns its data through write-back instead
      if (wb.valid && wb.ready && wb.wr_en) begin
        if (wb.warp == warp_t'(KILL_WARP)) begin
          killed_writes++;
        end else begin
          for (int l = 0; l < LANES; l++) begin
            if (wb.mask[int'(wb.beat)*LANES+l]) begin
              live_data[int'(wb.beat)*LANES+l] = wb.data[l];
              live_mask[int'(wb.beat)*LANES+l] = 1'b1;
            end
          end
        end
      end
      if (wb.valid && wb.ready && wb.last && wb.warp == warp_t'(LIVE_WARP)) live_completions++;
      if (lsu_fault.valid) fail("address fault in the kill test");
    end
    wb.ready <= ($urandom_range(3) != 0);
    mrfwr.ready <= ($urandom_range(3) != 0);
  end

  // Issue one warp instruction to the load-store unit, every lane on one line
  task automatic lsu_issue(int unsigned warp, lsu_op_e op, logic [LINE_ADDR_W-1:0] line, mask_t mask,
                           warp_data_t operand);
    issue_t inst;
    inst = '0;
    inst.uop.unit = UNIT_LSU;
    inst.uop.op = 6'(op);
    inst.uop.rd = 6'd9;
    inst.uop.rd_en = 1'b1;
    inst.uop.pc = 32'h0000_2000 + 32'(lsu_seq) * 4;
    inst.uop.is_mem = 1'b1;
    inst.warp = warp_t'(warp);
    inst.seq = lsu_seq;
    inst.mask = mask;
    lsu_seq++;
    for (int b = 0; b < BEATS; b++) begin
      exec.valid <= 1'b1;
      exec.inst <= inst;
      exec.beat <= beat_t'(b);
      for (int l = 0; l < LANES; l++) begin
        exec.a[l] <= {line, LINE_OFF_W'(((b * LANES + l) % LINE_WORDS) * 4)};
        exec.b[l] <= operand[b*LANES+l];
        exec.c[l] <= operand[b*LANES+l];
      end
      @(posedge clk);
      while (!exec.ready) @(posedge clk);
    end
    exec.valid <= 1'b0;
  endtask

  // ---------------------------------------------------------------------
  // Instruction fills, one at a time as the icache sends them
  // ---------------------------------------------------------------------
  bit ifill_enable;
  bit ifill_open;
  logic [LINE_ADDR_W-1:0] ifill_line;
  logic [1:0] ifill_next;
  int unsigned ifill_lines;

  always @(posedge clk) begin
    if (!rst_n) begin
      ifill.req_valid <= 1'b0;
      ifill_open = 1'b0;
      ifill_next = '0;
    end else begin
      if (ifill.resp_valid) begin
        logic [AXI_DATA_W-1:0] want;
        for (int w = 0; w < n_beat_words; w++) begin
          want[w*32+:32] = l2_read({ifill_line, LINE_OFF_W'(0)} + int'(ifill.resp_beat) * 32 + w * 4);
        end
        if (!ifill_open) fail("instruction fill beat with no fill open");
        if (ifill.resp_beat != ifill_next) fail($sformatf("instruction fill beat %0d, expected %0d", ifill.resp_beat, ifill_next));
        if (ifill.resp_data !== want) fail($sformatf("instruction fill of line %h beat %0d has wrong data", ifill_line, ifill.resp_beat));
        if (ifill.resp_err) fail("instruction fill error");
        if (ifill.resp_last != (ifill.resp_beat == 2'(AXI_BEATS_PER_LINE - 1))) fail("instruction fill last flag");
        ifill_next = ifill.resp_beat + 1'b1;
        if (ifill.resp_last) begin
          ifill_open = 1'b0;
          ifill_next = '0;
          ifill_lines++;
        end
      end
      if (ifill.req_valid && ifill.req_ready) begin
        ifill.req_valid <= 1'b0;
        ifill_open = 1'b1;
      end else if (!ifill.req_valid && !ifill_open && ifill_enable && $urandom_range(9) == 0) begin
        ifill_line = BASE_LINE + LINE_ADDR_W'(61440 + $urandom_range(1023));
        ifill.req_valid <= 1'b1;
        ifill.req_line <= ifill_line;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Resets of a single edge under traffic
  // ---------------------------------------------------------------------
  localparam int unsigned SHORT_TARGETS = 8;
  localparam int unsigned FAR_LINE = 36864;

  bit traffic_stop;
  bit traffic_bursts;
  bit traffic_running;
  int unsigned first_cycle_requests;

  // Loads, stores and atomics of the same-line pool, with misses and stores to lines far apart
  task automatic traffic();
    traffic_running = 1'b1;
    while (!traffic_stop) begin
      int unsigned pick;
      pick = $urandom_range(99);
      if (traffic_bursts) begin
        // More lines than fill buffers, then hitting reads that hold the array port
        for (int i = 0; i < BURST_LINES; i++) full_line_load(BASE_LINE + LINE_ADDR_W'(FAR_LINE + $urandom_range(4095)));
        for (int i = 0; i < 16; i++) load_word(pool_line(0), i);
      end else if (pick < 50) begin
        random_request(12);
      end else if (pick < 85) begin
        full_line_load(BASE_LINE + LINE_ADDR_W'(FAR_LINE + $urandom_range(4095)));
      end else begin
        store_word(BASE_LINE + LINE_ADDR_W'(FAR_LINE + $urandom_range(4095)), $urandom_range(LINE_WORDS - 1),
                   $urandom());
      end
    end
    traffic_running = 1'b0;
  endtask

  function automatic string target_name(int unsigned target);
    case (target)
      0: return "load miss taken";
      1: return "line fill part way";
      2: return "store on the bus";
      3: return "store taken";
      4: return "atomic in its slot";
      5: return "response refused";
      6: return "instruction fill part way";
      default: return "beats in the direct queue";
    endcase
  endfunction

  // Looked at between edges. A handshake target resets one edge later, so
  // that what it handed over is inside the L1 at the reset edge.
  function automatic bit target_seen(int unsigned target);
    case (target)
      0: return dut.accept_alloc;
      1: return rvalid && rready && !rlast;
      2: return dut.wq_pending && (awvalid || wvalid);
      3: return dut.accept_store;
      4: return dut.atomic_busy;
      5: return dmem.resp_valid && !dmem.resp_ready;
      6: return ifill.resp_valid && !ifill.resp_last;
      default: return dut.u_fill.direct_valid != '0;
    endcase
  endfunction

  // rst_n low at exactly one rising edge. The scoreboard forgets what the
  // reset drops and takes the L2 as the reference.
  task automatic short_reset(int unsigned target);
    longint unsigned start;
    start = cycle;
    @(negedge clk);
    while (!target_seen(target)) begin
      @(negedge clk);
      if (cycle - start > 20000) begin
        fail($sformatf("one-edge reset: no %s in 20000 cycles", target_name(target)));
        break;
      end
    end
    if (target == 0 || target == 3) @(negedge clk);
    $display("one-edge reset at %0d: %s, %0d reads outstanding, write queue %0d, atomic %0d, response %0d", cycle + 1,
             target_name(target), reads_outstanding, dut.wq_pending, dut.atomic_busy, dmem.resp_valid);
    rst_n = 1'b0;
    @(posedge clk);
    foreach (tags[i]) tags[i].busy = 1'b0;
    outstanding = 0;
    ref_mem = l2_mem;
    rst_n <= 1'b1;

    // Reset values in the first cycle
    @(negedge clk);
    if (dut.mshr_valid != '0 || dut.u_mshr.tag_valid != '0 || dut.wq_pending || dut.atomic_busy
        || dut.u_fill.direct_valid != '0) begin
      fail("one-edge reset: MSHRs, tags, write queue, atomic slots or direct queue not cleared");
    end
    if (dmem.resp_valid || dmem.miss_valid || ctx.l1_writes_pending || fault.valid || ifill.resp_valid
        || count.l1_hits != 0 || count.l1_misses != 0) begin
      fail("one-edge reset: a report or response in the first cycle");
    end
    if (arvalid || awvalid || wvalid) fail("one-edge reset: AXI request in the first cycle");
    if (tbd.req_valid) first_cycle_requests++;

    // A request presented in the first cycle is taken at the next edge
    @(negedge clk);
    if (!dmem.req_ready) fail("one-edge reset: intake not ready in the second cycle");
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------
  initial begin
    int unsigned seed;
    longint unsigned start;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    rst_n = 1'b0;
    tbd.req_valid = 1'b0;
    ifill.req_valid = 1'b0;
    ifill_enable = 1'b0;
    traffic_running = 1'b0;
    traffic_bursts = 1'b0;
    ctx.kernel_start = 1'b0;
    ctx.warp_killed = '0;
    ctx.kparam = '0;
    ctx.warp_cta = '0;
    ctx.cta_smem_base = '0;
    lsu_mode = 1'b0;
    exec.valid = 1'b0;
    lsu_seq = '0;
    set_slave(5, 40, 80, 80);
    exfail_pct = 0;
    exfail_every = 0;
    excl_delay_max = 0;
    aim_fail_b = 1'b0;
    spin_measure = 1'b0;
    stream_measure = 1'b0;
    accept_measure = 1'b0;
    q_warp = 0;
    interleave_pct = 100;
    no_monitor = 1'b0;
    err_line_enable = 1'b0;
    resp_ready_pct = 80;
    max_outstanding = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // R2: load miss, store to the same line, load of the stored word, read delayed
    set_slave(150, 200, 100, 100);
    load_line(pool_line(0));
    store_word(pool_line(0), 5, 32'hCAFE_0005);
    load_word(pool_line(0), 5);
    load_word(pool_line(0), 6);
    drain(5000);
    load_word(pool_line(0), 5);
    drain(5000);
    compare_memory("same-line ordering");

    // B3: streaming full-line loads at 200 cycles. The whole-stream figure
    // includes the first 200-cycle round trip, so the sustained rate is taken
    // from the first response to the last.
    set_slave(200, 200, 100, 100);
    resp_ready_pct = 100;
    interleave_pct = 25;
    bytes_returned = 0;
    stream_lines = 0;
    stream_r_stalls = 0;
    stream_r_beats = 0;
    stream_direct_beats = 0;
    stream_measure = 1'b1;
    start = cycle;
    for (int i = 0; i < 4 * L1_MSHRS; i++) full_line_load(BASE_LINE + LINE_ADDR_W'(4096 + i));
    drain(20000);
    stream_measure = 1'b0;
    begin
      real sustained;
      real bound;
      sustained = real'((stream_lines - 1) * LINE_BYTES) / real'(stream_last - stream_first);
      // One line a round trip per MSHR, or one R beat a cycle
      bound = real'(L1_MSHRS * LINE_BYTES) / 200.0;
      if (bound > real'(AXI_DATA_W / 8)) bound = real'(AXI_DATA_W / 8);
      $display("streaming loads: %0d bytes in %0d cycles, %0.1f bytes per cycle",
               bytes_returned, cycle - start, real'(bytes_returned) / real'(cycle - start));
      $display("streaming loads, sustained: %0.1f bytes per cycle (bound %0.1f), R stalled %0d of %0d beats, %0d direct beats",
               sustained, bound, stream_r_stalls, stream_r_beats, stream_direct_beats);
      if (sustained < 0.95 * bound) fail($sformatf("sustained streaming %0.1f bytes per cycle, below 95%% of %0.1f", sustained, bound));
    end
    resp_ready_pct = 80;
    interleave_pct = 100;

    // Accept rate of back-to-back line requests
    set_slave(200, 200, 100, 100);
    resp_ready_pct = 100;
    for (int i = 0; i < 8; i++) full_line_load(BASE_LINE + LINE_ADDR_W'(20480 + i));
    drain(5000);
    accept_start();
    for (int i = 0; i < 64; i++) full_line_load(BASE_LINE + LINE_ADDR_W'(20480 + i % 8));
    accept_measure = 1'b0;
    drain(5000);
    begin
      // The large build reads a line in one array access, the small build in four
      real expected;
      expected = 1.0 / real'(LINE_BYTES / L1_READ_BYTES);
      $display("accept rate, hitting loads: %0.2f requests per cycle (expected %0.2f)", accept_rate(), expected);
      if (accept_rate() < expected - 0.01) fail("hitting loads not accepted at the read rate");
    end

    // Misses to distinct lines in distinct sets, with fills and serving of
    // earlier lines under way
    set_slave(20, 40, 100, 100);
    accept_start();
    for (int i = 0; i < L1_MSHRS; i++) full_line_load(BASE_LINE + LINE_ADDR_W'(24576 + i));
    accept_measure = 1'b0;
    $display("accept rate, misses: %0.2f requests per cycle", accept_rate());
    if (accept_rate() < 0.99) fail("misses to distinct lines not accepted every cycle");
    drain(5000);

    // Store lines, as many as the write queue holds
    set_slave(200, 200, 100, 100);
    accept_start();
    for (int i = 0; i < 4; i++) store_word(BASE_LINE + LINE_ADDR_W'(28672 + i), i, 32'h5400_0000 + i);
    accept_measure = 1'b0;
    $display("accept rate, store lines into the write queue: %0.2f requests per cycle", accept_rate());
    if (accept_rate() < 0.99) fail("store lines not accepted every cycle while the write queue has room");
    drain(5000);

    // A scattered warp store of 32 lines is paced by the write issuer, which
    // sends a line's four W beats and then turns around for a cycle
    set_slave(5, 10, 100, 100);
    accept_start();
    for (int i = 0; i < 32; i++) store_word(BASE_LINE + LINE_ADDR_W'(28800 + 3 * i), i, 32'h5500_0000 + i);
    accept_measure = 1'b0;
    $display("accept rate, 32 store lines: %0.2f requests per cycle (issuer bound %0.2f)", accept_rate(),
             1.0 / real'(AXI_BEATS_PER_LINE + 1));
    if (accept_rate() < 0.99 / real'(AXI_BEATS_PER_LINE + 1)) fail("store lines not accepted at the write issuer's rate");
    drain(5000);
    compare_memory("accept-rate streams");
    resp_ready_pct = 80;

    // Histogram: every lane adds one to a random bin of eight lines, 200-cycle L2
    set_slave(200, 200, 100, 100);
    resp_ready_pct = 100;
    begin
      int unsigned lanes;
      lanes = 0;
      start = cycle;
      for (int i = 0; i < 64; i++) begin
        q_kind = DMEM_ATOMIC;
        q_op = LSU_AMOADD;
        q_line = BASE_LINE + LINE_ADDR_W'(40960 + i % 8);
        q_mask = '1;
        for (int l = 0; l < n_threads; l++) begin
          q_offset[l] = LINE_OFF_W'($urandom_range(LINE_WORDS - 1) * 4);
          q_data[l] = 32'd1;
        end
        send();
        lanes += THREADS;
      end
      drain(200000);
      $display("histogram atomics: %0d lanes in %0d cycles, %0.2f lanes per cycle", lanes, cycle - start,
               real'(lanes) / real'(cycle - start));
    end
    compare_memory("histogram atomics");
    resp_ready_pct = 80;

    // R3: atomics with forced exclusive failures
    set_slave(5, 60, 80, 80);
    exfail_pct = 40;
    for (int i = 0; i < 12; i++) atomic(i % 2 ? LSU_AMOADD : LSU_AMOCAS, pool_line(i % 3), i % 3 == 0);
    drain(20000);
    compare_memory("atomics with exclusive failures");
    $display("exclusive writes %0d, failed %0d", exclusive_writes, exclusive_fails);
    if (exclusive_fails == 0) fail("no exclusive failure was forced");
    exfail_pct = 0;

    // A store right behind an atomic of its line must wait for the exclusive
    // write, or a failed monitor makes the retry apply the atomic after it
    exfail_pct = 50;
    for (int i = 0; i < 6; i++) begin
      atomic(LSU_AMOADD, pool_line(4), 1'b1);
      store_word(pool_line(4), q_offset[0] / 4, 32'h5100_0000 + i);
      load_word(pool_line(4), q_offset[0] / 4);
    end
    drain(20000);
    compare_memory("store behind an atomic");
    exfail_pct = 0;

    // Design review C2-a: a younger store or load of an atomic's line, from the
    // same warp or another, must wait for the exclusive write's EXOKAY. The L2
    // holds exclusive writes back and lets later stores on the store ID pass.
    set_slave(5, 60, 90, 90);
    excl_delay_max = 150;
    cover_behind_atomic = 0;
    writes_overtaken = 0;
    for (int i = 0; i < 24; i++) begin
      logic [LINE_ADDR_W-1:0] line;
      int unsigned word;
      line = pool_line(6 + i % 3);
      q_warp = i % 4;
      atomic(LSU_AMOADD, line, 1'b1);
      word = q_offset[0] / 4;
      for (int k = 0; k < 6; k++) begin
        store_word(pool_line(9), (i + k) % LINE_WORDS, 32'h5300_0000 + i * 8 + k);
        repeat (20) @(posedge clk);
      end
      q_warp = (i + i / 4) % 4;
      if (i % 2 == 0) store_word(line, word, 32'h5200_0000 + i);
      load_word(line, word);
    end
    drain(40000);
    compare_memory("same line behind an atomic, exclusive writes overtaken");
    if (cover_behind_atomic == 0) fail("no request met an atomic of its line");
    if (writes_overtaken == 0) fail("no store overtook a held exclusive write");

    // An atomic that waits for a slot holds back the younger load of its line
    set_slave(100, 150, 100, 100);
    for (int i = 0; i < 4; i++) atomic(LSU_AMOADD, BASE_LINE + LINE_ADDR_W'(12288 + i), 1'b0);
    atomic(LSU_AMOSWAP, pool_line(10), 1'b1);
    load_word(pool_line(10), q_offset[0] / 4);
    drain(20000);
    compare_memory("load behind an atomic waiting for a slot");

    // Design review C2-b: histogram with every third exclusive write failed, the
    // failures aimed at cycles where another slot returns its old values
    set_slave(60, 100, 100, 100);
    excl_delay_max = 40;
    exfail_every = 3;
    aim_fail_b = 1'b1;
    resp_ready_pct = 100;
    cover_fail_respond = 0;
    for (int i = 0; i < 48; i++) begin
      q_kind = DMEM_ATOMIC;
      q_op = LSU_AMOADD;
      q_line = BASE_LINE + LINE_ADDR_W'(40960 + i % 6);
      q_mask = '1;
      for (int l = 0; l < n_threads; l++) begin
        q_offset[l] = LINE_OFF_W'($urandom_range(LINE_WORDS - 1) * 4);
        q_data[l] = 32'd1;
      end
      send();
    end
    drain(200000);
    compare_memory("histogram with every third exclusive write failed");
    $display("failed exclusive writes while another slot returned old values: %0d", cover_fail_respond);
    if (cover_fail_respond == 0) fail("no exclusive failure met another slot's response");
    aim_fail_b = 1'b0;
    resp_ready_pct = 80;

    // AMOCAS spin lock on word 0 of a line: four warps try to take it, its
    // holder releases it with a store, and other words of the line are stored
    // in between. A second taking of a held lock shows as a wrong old value.
    set_slave(5, 80, 90, 90);
    exfail_every = 2;
    for (int i = 0; i < 40; i++) begin
      q_warp = i % 4;
      cas_word(pool_line(11), 0, 32'd0, 32'(i % 4 + 1));
      q_warp = (i + 1) % 4;
      store_word(pool_line(11), 1 + i % 7, 32'h5400_0000 + i);
      if (i % 3 == 2) store_word(pool_line(11), 0, 32'd0);
    end
    drain(40000);
    compare_memory("AMOCAS spin lock with stores to its line");
    exfail_every = 0;
    excl_delay_max = 0;
    q_warp = 0;

    // R3: a slave without a monitor gives a bus error and writes nothing
    no_monitor = 1'b1;
    bus_errors = 0;
    atomic(LSU_AMOADD, pool_line(1), 1'b0);
    drain(5000);
    if (bus_errors != 1) fail("no bus error from a slave without a monitor");
    no_monitor = 1'b0;
    compare_memory("atomic without monitor");

    // Design review S4: interleaved beats with an atomic outstanding
    set_slave(20, 80, 100, 100);
    for (int i = 0; i < BURST_LINES; i++) full_line_load(BASE_LINE + LINE_ADDR_W'(8192 + i));
    atomic(LSU_AMOADD, pool_line(2), 1'b1);
    for (int i = BURST_LINES; i < 2 * BURST_LINES; i++) full_line_load(BASE_LINE + LINE_ADDR_W'(8192 + i));
    drain(20000);
    compare_memory("atomic among fills");

    // Design review S3: fence with misses in flight, then reads of lines stored before it
    set_slave(50, 150, 80, 80);
    for (int i = 0; i < 6; i++) load_line(pool_line(i));
    store_word(pool_line(3), 1, 32'h1234_5678);
    fence();
    for (int i = 0; i < 6; i++) load_line(pool_line(i));
    drain(20000);
    compare_memory("fence");

    // Design review C5-a: twice as many lines as fill buffers read at once, so some find no fill buffer
    // and queue their beats behind hitting reads. A store, fence or atomic then
    // reaches a queued line, and its words are read again.
    begin
      logic [LINE_ADDR_W-1:0] spin_line;
      spin_line = BASE_LINE + LINE_ADDR_W'(24576);
      set_slave(40, 40, 100, 100);
      load_line(spin_line);
      drain(5000);
      targets_found = 0;
      cover_store_queued = 0;
      cover_fence_queued = 0;
      cover_atomic_queued = 0;
      for (int i = 0; i < 24; i++) begin
        logic [LINE_ADDR_W-1:0] first;
        logic [LINE_ADDR_W-1:0] target;
        bit found;
        int unsigned spins;
        first = BASE_LINE + LINE_ADDR_W'(20480 + i * BURST_LINES);
        target = first + LINE_ADDR_W'(BURST_LINES - 1);
        for (int k = 0; k < BURST_LINES; k++) full_line_load(first + LINE_ADDR_W'(k));

        // Hitting reads until a line has its last beat in and beats still queued
        found = 1'b0;
        spins = 0;
        while (!found && spins < 400) begin
          load_word(spin_line, spins % LINE_WORDS);
          spins++;
          for (int e = 0; e < 8; e++) begin
            if (dut.u_fill.direct_valid[e] && !dut.u_mshr.mshr_open[dut.u_fill.direct_entry_mshr[e]]) begin
              target = dut.mshr_line[dut.u_fill.direct_entry_mshr[e]];
              found = 1'b1;
            end
          end
        end
        if (found) targets_found++;

        case (i % 3)
          0: store_word(target, 1, 32'h5500_0000 + i);
          1: fence();
          default: atomic(LSU_AMOADD, target, 1'b1);
        endcase
        load_word(target, 1);
        for (int k = 0; k < BURST_LINES; k++) full_line_load(first + LINE_ADDR_W'(k));
        drain(20000);
      end
      compare_memory("store, fence and atomic on lines with queued beats");
      $display("queued lines met by: %0d store cycles after the last beat, %0d fences, %0d atomics (%0d of 24 aimed)",
               cover_store_queued, cover_fence_queued, cover_atomic_queued, targets_found);
      if (cover_store_queued == 0) fail("no store met a line with queued beats after its last beat");
      if (cover_fence_queued == 0) fail("no fence met queued beats");
      if (cover_atomic_queued == 0) fail("no atomic met a line with queued beats");

      // Design review C5-b: a spin loop of hitting reads while every fill
      // buffer is taken. The lines with queued beats must complete while it spins.
      set_slave(40, 40, 100, 100);
      resp_ready_pct = 100;
      load_line(spin_line);
      drain(5000);
      begin
        logic [LINE_ADDR_W-1:0] spin_lines[BURST_LINES];
        int unsigned line_tags[BURST_LINES];
        int unsigned spins;
        bit waiting;
        for (int k = 0; k < BURST_LINES; k++) begin
          spin_lines[k] = BASE_LINE + LINE_ADDR_W'(28672 + k);
          full_line_load(spin_lines[k]);
          line_tags[k] = last_tag;
        end
        spins = 0;
        waiting = 1'b1;
        spin_cycles = 0;
        spin_read_cycles = 0;
        spin_measure = 1'b1;
        while (waiting) begin
          load_word(spin_line, spins % LINE_WORDS);
          spins++;
          waiting = 1'b0;
          for (int k = 0; k < BURST_LINES; k++) begin
            if (tags[line_tags[k]].busy && tags[line_tags[k]].line == spin_lines[k]) waiting = 1'b1;
          end
          if (waiting && spins > 3000) begin
            fail("lines with queued beats starved by spinning reads");
            break;
          end
        end
        spin_measure = 1'b0;
        $display("spin: queued lines completed after %0d spinning reads, reads wanted the array in %0d of %0d cycles",
                 spins, spin_read_cycles, spin_cycles);
        if (spin_read_cycles * 10 < spin_cycles * 9) fail("the spinning reads left the array port idle");
      end
      drain(20000);
      resp_ready_pct = 80;
    end

    // Bus error on a read
    err_line_enable = 1'b1;
    err_line = BASE_LINE + LINE_ADDR_W'(32768);
    bus_errors = 0;
    load_line(err_line);
    drain(5000);
    if (bus_errors != 1) fail("no bus error on a SLVERR read");
    store_faults = 0;
    store_word(err_line, 3, 32'hDEAD_0003);
    drain(5000);
    if (store_faults != 1) fail("a SLVERR write gave no fault");
    err_line_enable = 1'b0;

    // Random same-line traffic
    set_slave(1, 60, 70, 70);
    for (int i = 0; i < 1500; i++) begin
      random_request(12);
      if ($urandom_range(9) == 0) repeat ($urandom_range(20)) @(posedge clk);
    end
    drain(50000);
    compare_memory("random same-line traffic");

    // R7: a CTA is killed while its warp has two loads of one line and an
    // atomic in flight. The L1 still answers each of them, and the load-store
    // unit must drop the data, while a load of another CTA lands normally.
    lsu_mode = 1'b1;
    set_slave(300, 300, 100, 100);
    ctx.kparam.glob_base = 32'h1000_0000;
    ctx.kparam.glob_limit = 32'h2000_0000;
    ctx.kparam.smem_bytes = 17'd1024;
    ctx.warp_cta[KILL_WARP] = cta_t'(1);
    ctx.warp_cta[LIVE_WARP] = cta_t'(2);
    lsu_requests = 0;
    lsu_responses = 0;
    killed_writes = 0;
    live_completions = 0;
    live_mask = '0;
    begin
      logic [LINE_ADDR_W-1:0] load_line_killed;
      logic [LINE_ADDR_W-1:0] atomic_line_killed;
      logic [LINE_ADDR_W-1:0] live_line;
      warp_data_t ones;
      load_line_killed = BASE_LINE + LINE_ADDR_W'(49152);
      atomic_line_killed = load_line_killed + 1'b1;
      live_line = load_line_killed + 2'd2;
      for (int l = 0; l < n_threads; l++) ones[l] = 32'd1;
      lsu_issue(KILL_WARP, LSU_LW, load_line_killed, '1, ones);
      lsu_issue(KILL_WARP, LSU_LW, load_line_killed, '1, ones);
      lsu_issue(KILL_WARP, LSU_AMOADD, atomic_line_killed, '1, ones);
      lsu_issue(LIVE_WARP, LSU_LW, live_line, '1, ones);
      start = cycle;
      while (lsu_requests != 4) begin
        @(posedge clk);
        if (cycle - start > 2000) $fatal(1, "kill test: the load-store unit sent %0d requests", lsu_requests);
      end
      // The atomic lands in memory even though its results are dropped
      for (int l = 0; l < n_threads; l++) begin
        int unsigned a;
        a = {atomic_line_killed, LINE_OFF_W'((l % LINE_WORDS) * 4)};
        ref_mem[a] = ref_read(a) + 32'd1;
      end
      repeat (20) @(posedge clk);
      if (lsu_responses != 0) fail("kill test: a response came back before the kill");
      $display("kill test: %0d reads outstanding when the CTA is killed", reads_outstanding);
      ctx.warp_killed[KILL_WARP] = 1'b1;
      start = cycle;
      while (lsu_responses != 4 || live_completions != 1) begin
        @(posedge clk);
        if (cycle - start > 5000) $fatal(1, "kill test: %0d responses, %0d live completions", lsu_responses, live_completions);
      end
      repeat (50) @(posedge clk);
      if (killed_writes != 0) fail($sformatf("kill test: %0d MRF writes for the killed warp", killed_writes));
      if (live_mask != '1) fail($sformatf("kill test: live warp lanes written %h", live_mask));
      for (int l = 0; l < n_threads; l++) begin
        word_t want;
        want = ref_read({live_line, LINE_OFF_W'((l % LINE_WORDS) * 4)});
        if (live_data[l] !== want) fail($sformatf("kill test: live lane %0d got %h, expected %h", l, live_data[l], want));
      end
    end
    drain(20000);
    compare_memory("killed CTA");
    ctx.warp_killed = '0;
    lsu_mode = 1'b0;

    // Reset with every MSHR reading, then traffic in the first cycle after
    set_slave(300, 400, 100, 100);
    for (int i = 0; i < L1_MSHRS; i++) full_line_load(BASE_LINE + LINE_ADDR_W'(16384 + i));
    repeat (60) @(posedge clk);
    $display("reads outstanding at reset: %0d", reads_outstanding);
    if (reads_outstanding != L1_MSHRS) fail("not every MSHR was reading at reset");
    do_reset();
    set_slave(1, 40, 80, 80);
    load_line(pool_line(0));
    store_word(pool_line(0), 2, 32'hBEEF_0002);
    load_word(pool_line(0), 2);
    for (int i = 0; i < 300; i++) random_request(12);
    drain(20000);
    compare_memory("after reset");

    // Resets of one edge with misses, fills, stores, atomics, responses and
    // instruction fills in flight, each followed by the same checks
    ifill_enable = 1'b1;
    ifill_lines = 0;
    first_cycle_requests = 0;
    for (int k = 0; k < 2 * SHORT_TARGETS; k++) begin
      traffic_bursts = k % SHORT_TARGETS == SHORT_TARGETS - 1;
      if (traffic_bursts) set_slave(40, 40, 100, 100);
      else if (k % 2 == 0) set_slave(100, 400, 90, 90);
      else set_slave(20, 200, 70, 70);
      traffic_stop = 1'b0;
      fork
        traffic();
      join_none
      repeat ($urandom_range(600, 20)) @(posedge clk);
      short_reset(k % SHORT_TARGETS);
      traffic_stop = 1'b1;
      wait (!traffic_running);
      set_slave(1, 40, 80, 80);
      load_line(pool_line(0));
      store_word(pool_line(0), 2, 32'hBEEF_0100 + k);
      load_word(pool_line(0), 2);
      for (int i = 0; i < 100; i++) random_request(12);
      drain(20000);
      compare_memory($sformatf("after one-edge reset %0d", k));
    end
    ifill_enable = 1'b0;
    traffic_bursts = 1'b0;
    while (ifill_open || ifill.req_valid) @(posedge clk);
    $display("one-edge resets: %0d with a request in the first cycle, %0d instruction fills", first_cycle_requests,
             ifill_lines);
    if (first_cycle_requests == 0) fail("no one-edge reset had a request in its first cycle");
    if (ifill_lines == 0) fail("no instruction fill completed");

    $display("hits %0d misses %0d, most reads outstanding %0d", hits, misses, max_outstanding);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_l1d");
    $finish;
  end

  initial begin
    #4000000;
    $fatal(1, "global timeout");
  end

endmodule
