// Fetch and decode. Each cycle one round-robin arbiter per I-cache data bank
// picks a warp whose fetch PC falls in that bank, so two warps can fetch at
// once (F1 tags and bank read, F2 data, D decode and buffer write). A warp
// that misses waits for its line while the others keep fetching. Behind a
// control instruction we fetch exactly one static guess and hold it out of the
// buffer head. A redirect to the held PC releases it, and any other redirect
// or a launch restarts the warp, a redirect ahead of ordinary fetches.
module aby_fetch
  import aby_pkg::*;
(
    input logic clk,
    input logic rst_n,
    aby_ctx_if.fetch ctx,
    aby_launch_if.sink launch,
    aby_ibuf_if.fetch ibuf,
    aby_redirect_if.fetch redirect,
    aby_ifill_if.fetch ifill,
    aby_debug_if.fetch dbg
);

  localparam int unsigned BANKS = 2;
  localparam int unsigned FILLS = 2;
  localparam int unsigned FILL_W = $clog2(FILLS);
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned BANK_BIT = 3;
  localparam int unsigned PAIR_BIT = 2;

  typedef logic [1:0] slots_t;

  function automatic slots_t pair_count(logic pair);
    return pair ? 2'd2 : 2'd1;
  endfunction

  // Warp fetch state
  logic [WARPS-1:0] started;
  word_t [WARPS-1:0] fetch_pc;
  logic [WARPS-1:0] waiting;
  logic [WARPS-1:0] waiting_any;
  logic [WARPS-1:0][FILL_W-1:0] wait_fill;
  slots_t [WARPS-1:0] inflight;
  slots_t [WARPS-1:0] occupancy;

  // Control wait of each warp
  logic [WARPS-1:0] ctrl_pending;
  logic [WARPS-1:0] guess_fetched;
  logic [WARPS-1:0] guess_held;
  logic [WARPS-1:0] guess_held_next;
  logic [WARPS-1:0] guess_ctrl;
  logic [WARPS-1:0] refill;
  logic [WARPS-1:0] squash;
  logic [WARPS-1:0] drop;

  // A redirect to the held guess keeps it
  word_t held_pc;
  logic keep;
  logic [WARPS-1:0] release_guess;

  assign held_pc = ibuf.head[redirect.warp].pc;
  assign keep = redirect.valid && guess_held[redirect.warp]
    && (occupancy[redirect.warp] == 2'd1) && (held_pc == redirect.pc);

  // Launch and any other redirect restart a warp
  logic  [WARPS-1:0] flush;
  word_t [WARPS-1:0] flush_pc;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      flush[w] = 1'b0;
      flush_pc[w] = redirect.pc;
      release_guess[w] = keep && (redirect.warp == warp_t'(w));
      if (redirect.valid && (redirect.warp == warp_t'(w)) && !keep) begin
        flush[w] = 1'b1;
      end
      if (launch.valid && (launch.warp == warp_t'(w))) begin
        flush[w] = 1'b1;
        flush_pc[w] = launch.pc;
      end
    end
  end

  // Pops from the scheduler
  logic [WARPS-1:0] pop;

  always_comb begin
    pop = '0;
    for (int i = 0; i < ISSUE_W; i++) begin
      if (ibuf.pop_valid[i]) begin
        pop[ibuf.pop_warp[i]] = 1'b1;
      end
    end
  end

  // F1 eligibility. The pick starts from last cycle's valid and active warps,
  // because those inputs arrive late and the pick is long. A warp that has
  // left the pool is taken out of its grant at the end of the pick, so fetch
  // never works for it, and a warp that joins waits one cycle.
  logic [WARPS-1:0] live;
  logic [WARPS-1:0] live_q;
  logic [WARPS-1:0] eligible;
  logic [BANKS-1:0][WARPS-1:0] request;

  assign live = ctx.warp_valid & ibuf.active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_q <= '0;
    end else begin
      live_q <= live;
    end
  end

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      eligible[w] = started[w] && live_q[w] && !waiting[w]
        && !waiting_any[w] && ((occupancy[w] + inflight[w]) < slots_t'(ENTRIES))
        && !(ctrl_pending[w] && guess_fetched[w]);
      for (int b = 0; b < BANKS; b++) begin
        request[b][w] = eligible[w] && (fetch_pc[w][BANK_BIT] == 1'(b));
      end
    end
  end

  // Two instructions when aligned and both entries are free, never for a guess
  logic [WARPS-1:0] pair_ready;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      pair_ready[w] = !fetch_pc[w][PAIR_BIT] && (occupancy[w] == '0) && (inflight[w] == '0)
        && !ctrl_pending[w];
    end
  end

  // F1 pick and lookup, refills after a wrong guess first
  logic lookup_ready;
  logic [BANKS-1:0] pick_valid;
  logic [BANKS-1:0][WARPS-1:0] pick;
  logic [BANKS-1:0] grant_valid;
  logic [BANKS-1:0][WARPS-1:0] grant;
  warp_t [BANKS-1:0] grant_warp;
  word_t [BANKS-1:0] pick_pc;
  logic [BANKS-1:0] pick_pair;
  logic [BANKS-1:0] lookup_hit;
  logic [BANKS-1:0] lookup_wait;
  logic [BANKS-1:0] lookup_wait_any;
  logic [BANKS-1:0][FILL_W-1:0] lookup_fill;
  logic [BANKS-1:0][63:0] read_data;
  logic [BANKS-1:0] read_err;
  logic fill_done;
  logic [FILL_W-1:0] fill_done_id;
  logic cache_idle;

  for (genvar b = 0; b < BANKS; b++) begin : g_pick
    aby_fetch_arbiter #(
        .REQUESTERS(WARPS)
    ) u_arbiter (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request[b]),
        .urgent     (refill),
        .enable     (lookup_ready && !ctx.halt_req),
        .grant_valid(pick_valid[b]),
        .grant      (pick[b]),
        .grant_index(grant_warp[b])
    );

    assign grant[b] = pick[b] & live;
    assign grant_valid[b] = pick_valid[b] && (grant[b] != '0);

    // Picked warp's PC through an AND-OR select on the one-hot grant, which
    // is shallower than a mux tree on the encoded index
    always_comb begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        logic [WARPS-1:0] column;
        for (int w = 0; w < WARPS; w++) begin
          column[w] = fetch_pc[w][bit_index];
        end
        pick_pc[b][bit_index] = |(grant[b] & column);
      end
    end

    assign pick_pair[b] = |(grant[b] & pair_ready);
  end

  aby_fetch_icache #(
      .BANKS(BANKS),
      .FILLS(FILLS)
  ) u_icache (
      .clk            (clk),
      .rst_n          (rst_n),
      .kernel_start   (ctx.kernel_start),
      .lookup_ready   (lookup_ready),
      .lookup_valid   (grant_valid),
      .lookup_pc      (pick_pc),
      .lookup_hit     (lookup_hit),
      .lookup_wait    (lookup_wait),
      .lookup_wait_any(lookup_wait_any),
      .lookup_fill    (lookup_fill),
      .read_data      (read_data),
      .read_err       (read_err),
      .fill_done      (fill_done),
      .fill_done_id   (fill_done_id),
      .idle           (cache_idle),
      .ifill          (ifill)
  );

  assign ctx.icache_idle = cache_idle;

  // F2 and D stage registers
  logic [BANKS-1:0] f2_valid;
  warp_t [BANKS-1:0] f2_warp;
  word_t [BANKS-1:0] f2_pc;
  logic [BANKS-1:0] f2_pair;
  logic [BANKS-1:0] d_valid;
  warp_t [BANKS-1:0] d_warp;
  word_t [BANKS-1:0] d_pc;
  word_t [BANKS-1:0] d_next_pc;
  logic [BANKS-1:0] d_pair;
  logic [BANKS-1:0] d_err;
  logic [BANKS-1:0][1:0][31:0] d_instr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f2_valid <= '0;
      d_valid  <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        f2_valid[b] <= lookup_hit[b] && !drop[grant_warp[b]];
        d_valid[b]  <= f2_valid[b] && !drop[f2_warp[b]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (lookup_hit[b]) begin
        f2_warp[b] <= grant_warp[b];
        f2_pc[b]   <= pick_pc[b];
        f2_pair[b] <= pick_pair[b];
      end
      if (f2_valid[b]) begin
        d_warp[b] <= f2_warp[b];
        d_pc[b] <= f2_pc[b];
        d_next_pc[b] <= f2_pc[b] + 32'd4;
        d_pair[b] <= f2_pair[b];
        d_err[b] <= read_err[b];
        d_instr[b][0] <= f2_pc[b][PAIR_BIT] ? read_data[b][63:32] : read_data[b][31:0];
        d_instr[b][1] <= read_data[b][63:32];
      end
    end
  end

  // Decode
  uop_t [BANKS-1:0][1:0] d_uop;
  logic [BANKS-1:0][1:0] d_guess_taken;
  word_t [BANKS-1:0][1:0] d_guess_pc;
  logic [BANKS-1:0] write_valid;

  for (genvar b = 0; b < BANKS; b++) begin : g_decode
    for (genvar k = 0; k < 2; k++) begin : g_slot
      aby_fetch_decode u_decode (
          .instr      (d_instr[b][k]),
          .pc         ((k == 0) ? d_pc[b] : d_next_pc[b]),
          .fetch_err  (d_err[b]),
          .nx         (ctx.kparam.nx),
          .nf         (ctx.kparam.nf),
          .uop        (d_uop[b][k]),
          .guess_taken(d_guess_taken[b][k]),
          .guess_pc   (d_guess_pc[b][k])
      );
    end

    assign write_valid[b] = d_valid[b] && !flush[d_warp[b]];
  end

  // Control instructions at D. A write to a warp that already waits on one is
  // its guess. Otherwise a control instruction in slot 0 or slot 1 starts a
  // wait. A taken guess behind slot 0 drops slot 1 and everything younger in
  // flight, and steers the fetch PC to the target.
  logic  [BANKS-1:0] write_guess;
  logic  [BANKS-1:0] start_first;
  logic  [BANKS-1:0] start_second;
  logic  [BANKS-1:0] drop_second;
  logic  [BANKS-1:0] squash_young;
  logic  [BANKS-1:0] steer;
  word_t [BANKS-1:0] steer_pc;
  logic  [BANKS-1:0] hold_write;
  logic  [BANKS-1:0] guess_is_ctrl;
  logic  [BANKS-1:0] write_pair;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic pending;
      logic ctrl0;
      logic ctrl1;
      logic taken0;
      logic taken1;

      pending = ctrl_pending[d_warp[b]];
      ctrl0 = d_uop[b][0].is_ctrl;
      ctrl1 = d_pair[b] && d_uop[b][1].is_ctrl;
      taken0 = d_guess_taken[b][0];
      taken1 = d_guess_taken[b][1];

      write_guess[b] = write_valid[b] && pending;
      start_first[b] = write_valid[b] && !pending && ctrl0;
      start_second[b] = write_valid[b] && !pending && !ctrl0 && ctrl1;
      drop_second[b] = start_first[b] && taken0 && d_pair[b];
      squash_young[b] = start_first[b] && taken0;

      // The second slot is the guess when slot 0 falls through
      hold_write[b] = write_guess[b] || (start_first[b] && !taken0 && d_pair[b]);
      guess_is_ctrl[b] = (write_guess[b] && ctrl0) || (start_first[b] && !taken0 && ctrl1);

      steer[b] = 1'b0;
      steer_pc[b] = d_guess_pc[b][0];
      if ((write_guess[b] || start_first[b]) && ctrl0 && taken0) begin
        steer[b] = 1'b1;
      end else if ((start_second[b] || (start_first[b] && ctrl1)) && taken1) begin
        steer[b] = 1'b1;
        steer_pc[b] = d_guess_pc[b][1];
      end

      write_pair[b] = d_pair[b] && !drop_second[b];
    end
  end

  // Warps that lose their younger fetches this cycle
  always_comb begin
    squash = '0;
    for (int b = 0; b < BANKS; b++) begin
      if (squash_young[b]) begin
        squash[d_warp[b]] = 1'b1;
      end
    end
    drop = flush | squash;
  end

  // Instruction buffers
  aby_fetch_ibuf #(
      .PORTS(BANKS)
  ) u_ibuf (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .pop        (pop),
      .hold_next  (guess_held_next),
      .write_valid(write_valid),
      .write_warp (d_warp),
      .write_pair (write_pair),
      .write_uop  (d_uop),
      .head_valid (ibuf.head_valid),
      .head       (ibuf.head),
      .occupancy  (occupancy)
  );

  // Guess bookkeeping. We work out guess_fetched both without and with a hit
  // of this cycle's pick and let the hit in only at a final AND-OR, because
  // the pick, the tag compare and the hit already fill most of the cycle.
  logic   [WARPS-1:0] picked;
  slots_t [WARPS-1:0] settled;
  logic   [WARPS-1:0] fetched_without_hit;
  logic   [WARPS-1:0] hit_fetches_guess;

  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      logic first;
      logic second;
      logic paired;
      logic squashed;

      picked[w] = 1'b0;
      first = 1'b0;
      second = 1'b0;
      paired = 1'b0;
      squashed = 1'b0;
      settled[w] = inflight[w];
      for (int b = 0; b < BANKS; b++) begin
        if (lookup_hit[b] && grant[b][w]) begin
          picked[w] = 1'b1;
        end
        if (d_valid[b] && (d_warp[b] == warp_t'(w))) begin
          settled[w] = settled[w] - pair_count(d_pair[b]);
        end
        if ((d_warp[b] == warp_t'(w)) && start_first[b]) begin
          first = 1'b1;
          paired = d_pair[b];
          squashed = squash_young[b];
        end
        if ((d_warp[b] == warp_t'(w)) && start_second[b]) begin
          second = 1'b1;
        end
      end

      fetched_without_hit[w] = guess_fetched[w];
      hit_fetches_guess[w]   = ctrl_pending[w];
      if (release_guess[w] && guess_ctrl[w]) begin
        fetched_without_hit[w] = 1'b0;
        hit_fetches_guess[w]   = 1'b0;
      end

      // Without a second slot the guess is the warp's next fetch in flight,
      // if there is one, and this cycle's hit counts
      if (first) begin
        fetched_without_hit[w] = !squashed && (paired || (settled[w] != '0));
        hit_fetches_guess[w]   = !squashed && !paired;
      end
      if (second) begin
        fetched_without_hit[w] = 1'b0;
        hit_fetches_guess[w]   = 1'b0;
      end
    end
  end

  // Per-warp state update
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= '0;
      waiting <= '0;
      waiting_any <= '0;
      inflight <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        if (drop[w]) begin
          inflight[w] <= '0;
          waiting[w] <= 1'b0;
          waiting_any[w] <= 1'b0;
        end else begin
          inflight[w] <= picked[w] ? settled[w] + pair_count(pair_ready[w]) : settled[w];
          for (int b = 0; b < BANKS; b++) begin
            if (grant[b][w] && lookup_wait[b]) begin
              waiting[w] <= 1'b1;
            end
            if (grant[b][w] && lookup_wait_any[b]) begin
              waiting_any[w] <= 1'b1;
            end
          end
          if (fill_done && waiting[w] && (wait_fill[w] == fill_done_id)) begin
            waiting[w] <= 1'b0;
          end
          if (fill_done) begin
            waiting_any[w] <= 1'b0;
          end
        end

        if (launch.valid && (launch.warp == warp_t'(w))) begin
          started[w] <= 1'b1;
        end
      end
    end
  end

  // Held guess of the next cycle, which the buffer needs for its head valid
  always_comb begin
    for (int w = 0; w < WARPS; w++) begin
      guess_held_next[w] = guess_held[w];
      if (!rst_n || flush[w]) begin
        guess_held_next[w] = 1'b0;
      end else begin
        if (release_guess[w]) begin
          guess_held_next[w] = 1'b0;
        end
        for (int b = 0; b < BANKS; b++) begin
          if ((d_warp[b] == warp_t'(w)) && hold_write[b]) begin
            guess_held_next[w] = 1'b1;
          end
        end
      end
    end
  end

  // Control wait update
  always_ff @(posedge clk) begin
    guess_held <= guess_held_next;
    if (!rst_n) begin
      ctrl_pending <= '0;
      guess_fetched <= '0;
      guess_ctrl <= '0;
      refill <= '0;
    end else begin
      for (int w = 0; w < WARPS; w++) begin
        if (flush[w]) begin
          ctrl_pending[w] <= 1'b0;
          guess_fetched[w] <= 1'b0;
          guess_ctrl[w] <= 1'b0;
          refill[w] <= !(launch.valid && (launch.warp == warp_t'(w)));
        end else begin
          guess_fetched[w] <= fetched_without_hit[w] || (picked[w] && hit_fetches_guess[w]);
          if (picked[w]) begin
            refill[w] <= 1'b0;
          end

          // A kept guess that is itself a control instruction starts the next wait
          if (release_guess[w]) begin
            guess_ctrl[w] <= 1'b0;
            if (!guess_ctrl[w]) begin
              ctrl_pending[w] <= 1'b0;
            end
          end

          for (int b = 0; b < BANKS; b++) begin
            if (d_warp[b] == warp_t'(w)) begin
              if (start_first[b] || start_second[b]) begin
                ctrl_pending[w] <= 1'b1;
              end
              if (guess_is_ctrl[b]) begin
                guess_ctrl[w] <= 1'b1;
              end
            end
          end
        end
      end
    end
  end

  // Fetch PCs change only on a hit, a steer to a guess or a restart
  always_ff @(posedge clk) begin
    for (int w = 0; w < WARPS; w++) begin
      if (!rst_n) begin
        fetch_pc[w] <= '0;
      end else if (flush[w]) begin
        fetch_pc[w] <= flush_pc[w];
      end else begin
        for (int b = 0; b < BANKS; b++) begin
          if (lookup_hit[b] && grant[b][w]) begin
            fetch_pc[w] <= pick_pc[b] + (pick_pair[b] ? 32'd8 : 32'd4);
          end
          if (grant[b][w] && lookup_wait[b]) begin
            wait_fill[w] <= lookup_fill[b];
          end
        end
        for (int b = 0; b < BANKS; b++) begin
          if (steer[b] && (d_warp[b] == warp_t'(w))) begin
            fetch_pc[w] <= steer_pc[b];
          end
        end
      end
    end
  end

  // Debug PC of the selected warp, a cycle after the selection
  always_ff @(posedge clk) begin
    dbg.pc <= ibuf.head_valid[dbg.sel_warp] ? ibuf.head[dbg.sel_warp].pc : fetch_pc[dbg.sel_warp];
  end

endmodule
