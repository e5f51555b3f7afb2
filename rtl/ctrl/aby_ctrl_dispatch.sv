// CTA and warp dispatch for the kernel at the queue head. At kernel start we
// carve the MRF and shared memory into equal ranges and walk the first 32
// thread indices of a CTA one per cycle, which also yields the mixed-radix
// step from one warp to the next. A CTA then starts whenever a CTA slot and
// enough warp slots are free, and each warp gets its hidden register written
// before its launch pulse. Faults kill the faulting warp's CTA, and the
// kernel is done once every CTA has ended and the L1 has no write pending.
module aby_ctrl_dispatch
  import aby_pkg::*;
#(
  parameter int unsigned KERNEL_ID_W   = 4,
  parameter int unsigned FAULT_SOURCES = 4
) (
  input logic clk,
  input logic rst_n,

  // Queue head
  input  logic                      head_valid,
  input  kparam_t                   head_param,
  input  logic    [KERNEL_ID_W-1:0] head_id,
  input  logic    [            4:0] head_last_lanes,
  output logic                      pop,

  input logic halt_req,
  input logic l1_writes_pending,
  input logic icache_idle,

  // Faults and warp ends
  input logic  [FAULT_SOURCES-1:0] fault_valid,
  input logic  [FAULT_SOURCES-1:0] fault_warp_valid,
  input warp_t [FAULT_SOURCES-1:0] fault_warp,
  input logic                      done_valid,
  input warp_t                     done_warp,

  // Kernel context
  output kparam_t                              kparam,
  output logic                                 kernel_start,
  output logic                                 kernel_active,
  output logic    [WARPS-1:0]                  warp_valid,
  output cta_t    [WARPS-1:0]                  warp_cta,
  output logic    [WARPS-1:0][            5:0] warp_index,
  output ctaid_t  [ CTAS-1:0]                  cta_id,
  output logic    [ CTAS-1:0][SMEM_ADDR_W-1:0] cta_smem_base,
  output logic                                 kill_valid,
  output cta_t                                 kill_cta,
  output logic    [WARPS-1:0]                  warp_killed,

  // Warp launch
  output logic         launch_valid,
  output warp_t        launch_warp,
  output cta_t         launch_cta,
  output logic  [31:0] launch_pc,
  output mask_t        launch_mask,

  // Hidden register writes
  output logic       hidden_valid,
  input  logic       hidden_ready,
  output warp_t      hidden_warp,
  output beat_t      hidden_beat,
  output lane_data_t hidden_data,

  // Kernel status
  output logic                   kernel_done,
  output logic                   kernel_faulted,
  output logic [KERNEL_ID_W-1:0] running_id,
  output logic                   resident,

  // Slot accounting, observed by the checker
  output logic [WARPS-1:0] warp_busy,
  output logic [WARPS-1:0] warp_usable,
  output logic [ CTAS-1:0] cta_busy,
  output logic [ CTAS-1:0] cta_usable,
  output logic [ CTAS-1:0] cta_killed,
  output logic [ WARP_W:0] free_warps
);

  localparam int unsigned COUNT_W = WARP_W + 1;
  localparam int unsigned LANE_W = $clog2(THREADS);
  localparam int unsigned SMEM_UNIT_BYTES = 128;
  localparam int unsigned SMEM_UNIT_SHIFT = $clog2(SMEM_UNIT_BYTES);
  localparam int unsigned SMEM_UNITS = SMEM_BYTES >> SMEM_UNIT_SHIFT;
  localparam int unsigned SMEM_UNIT_W = $clog2(SMEM_UNITS + 1);

  typedef enum logic [2:0] {
    DISP_IDLE,
    DISP_PREPARE,
    DISP_RUN,
    DISP_PICK,
    DISP_WRITE,
    DISP_DRAIN
  } disp_state_e;

  typedef struct packed {
    logic [TID_Z_W-1:0] z;
    logic [TID_Y_W-1:0] y;
    logic [TID_X_W-1:0] x;
  } tid_t;

  disp_state_e state_q;

  // Kernel parameters and carve-out
  logic [4:0]              last_lanes_q;
  logic [SMEM_UNIT_W-1:0]  smem_units;
  logic [WARPS-1:0]        warp_usable_d;
  logic [CTAS-1:0]         cta_usable_d;
  logic [COUNT_W-1:0]      usable_count;
  logic [5:0]              warps_per_cta;

  assign warps_per_cta = kparam.warps_per_cta;
  assign smem_units = SMEM_UNIT_W'((18'(kparam.smem_bytes) + 18'(SMEM_UNIT_BYTES - 1)) >> SMEM_UNIT_SHIFT);

  always_comb begin
    for (int s = 0; s < WARPS; s++) begin
      warp_usable_d[s] = (13'(s + 1) * 13'(kparam.rows_per_warp)) <= 13'(MRF_ROWS);
    end
    for (int c = 0; c < CTAS; c++) begin
      cta_usable_d[c] = (15'(c + 1) * 15'(smem_units)) <= 15'(SMEM_UNITS);
    end
  end

  // Usable slots always form a run from slot 0
  always_comb begin
    usable_count = '0;
    for (int s = 0; s < WARPS; s++) begin
      if (warp_usable[s]) begin
        usable_count = COUNT_W'(s + 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warp_usable <= '0;
      cta_usable <= '0;
      cta_smem_base <= '0;
    end else if (state_q == DISP_PREPARE) begin
      warp_usable <= warp_usable_d;
      cta_usable <= cta_usable_d;
      for (int c = 0; c < CTAS; c++) begin
        cta_smem_base[c] <= SMEM_ADDR_W'((20'(c) * 20'(smem_units)) << SMEM_UNIT_SHIFT);
      end
    end
  end

  // Thread index walk at kernel start
  tid_t                      walk_q;
  tid_t                      walk_next;
  logic [LANE_W:0]           walk_lane_q;
  tid_t [THREADS-1:0]        base_tid_q;
  tid_t                      step_q;

  always_comb begin
    walk_next = walk_q;
    if (11'(walk_q.x) + 11'd1 < kparam.cta_x) begin
      walk_next.x = walk_q.x + 1'b1;
    end else begin
      walk_next.x = '0;
      if (11'(walk_q.y) + 11'd1 < kparam.cta_y) begin
        walk_next.y = walk_q.y + 1'b1;
      end else begin
        walk_next.y = '0;
        walk_next.z = walk_q.z + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == DISP_IDLE) begin
      walk_q <= '0;
    end else if (state_q == DISP_PREPARE) begin
      walk_q <= walk_next;
      if (walk_lane_q[LANE_W]) begin
        step_q <= walk_q;
      end else begin
        base_tid_q[walk_lane_q[LANE_W-1:0]] <= walk_q;
      end
    end
  end

  // Warp to warp step of every lane, carry-select so that the three digits
  // resolve in parallel instead of rippling
  tid_t [THREADS-1:0] cur_tid_q;
  tid_t [THREADS-1:0] next_tid;

  always_comb begin
    for (int l = 0; l < THREADS; l++) begin
      logic [TID_X_W:0]   x_sum;
      logic [TID_X_W+1:0] x_wrap;
      logic               x_carry;
      logic [TID_Y_W:0]   y_sum0;
      logic [TID_Y_W:0]   y_sum1;
      logic [TID_Y_W+1:0] y_wrap0;
      logic [TID_Y_W+1:0] y_wrap1;
      logic               y_carry0;
      logic               y_carry1;
      logic               y_carry;

      x_sum = (TID_X_W + 1)'(cur_tid_q[l].x) + (TID_X_W + 1)'(step_q.x);
      x_wrap = (TID_X_W + 2)'(x_sum) - (TID_X_W + 2)'(kparam.cta_x);
      x_carry = !x_wrap[TID_X_W+1];
      next_tid[l].x = x_carry ? x_wrap[TID_X_W-1:0] : x_sum[TID_X_W-1:0];

      y_sum0 = (TID_Y_W + 1)'(cur_tid_q[l].y) + (TID_Y_W + 1)'(step_q.y);
      y_sum1 = y_sum0 + 1'b1;
      y_wrap0 = (TID_Y_W + 2)'(y_sum0) - (TID_Y_W + 2)'(kparam.cta_y);
      y_wrap1 = (TID_Y_W + 2)'(y_sum1) - (TID_Y_W + 2)'(kparam.cta_y);
      y_carry0 = !y_wrap0[TID_Y_W+1];
      y_carry1 = !y_wrap1[TID_Y_W+1];
      if (x_carry) begin
        next_tid[l].y = y_carry1 ? y_wrap1[TID_Y_W-1:0] : y_sum1[TID_Y_W-1:0];
        y_carry = y_carry1;
      end else begin
        next_tid[l].y = y_carry0 ? y_wrap0[TID_Y_W-1:0] : y_sum0[TID_Y_W-1:0];
        y_carry = y_carry0;
      end

      next_tid[l].z = cur_tid_q[l].z + step_q.z + TID_Z_W'(y_carry);
    end
  end

  // CTA grid position
  ctaid_t next_ctaid_q;
  logic   last_cta;
  logic   all_started_q;

  assign last_cta = (next_ctaid_q.x == kparam.grid_x - 1'b1) &&
                    (next_ctaid_q.y == kparam.grid_y - 1'b1) &&
                    (next_ctaid_q.z == kparam.grid_z - 1'b1);

  // Slot choice
  logic [CTAS-1:0]  cta_free;
  logic [WARPS-1:0] warp_free;
  cta_t             cta_pick;
  warp_t            warp_pick;
  logic             cta_available;
  logic             start_cta;

  assign cta_free = cta_usable & ~cta_busy;
  assign warp_free = warp_usable & ~warp_busy;
  assign cta_available = |cta_free;

  always_comb begin
    cta_pick = '0;
    for (int c = CTAS - 1; c >= 0; c--) begin
      if (cta_free[c]) begin
        cta_pick = cta_t'(c);
      end
    end
    warp_pick = '0;
    for (int s = WARPS - 1; s >= 0; s--) begin
      if (warp_free[s]) begin
        warp_pick = warp_t'(s);
      end
    end
  end

  assign start_cta = (state_q == DISP_RUN) && !all_started_q && !halt_req && cta_available &&
                     (free_warps >= COUNT_W'(warps_per_cta));

  // Current CTA and warp
  cta_t       cur_cta_q;
  warp_t      cur_warp_q;
  logic [5:0] warp_num_q;
  beat_t      beat_q;
  logic       beat_last;
  logic       warp_last;
  logic       write_done;
  logic       blocked;
  logic       abort;
  logic       launch_now;
  logic [CTAS-1:0] kill_pending_q;

  assign beat_last = beat_q == beat_t'(BEATS - 1);
  assign warp_last = warp_num_q == warps_per_cta - 1'b1;
  assign write_done = (state_q == DISP_WRITE) && hidden_ready && beat_last;
  // A warp whose CTA has a kill pending is withdrawn instead of launched, so
  // the scheduler never sees a launch after the kill of its CTA
  assign blocked = cta_killed[cur_cta_q] || kill_pending_q[cur_cta_q];
  assign abort = write_done && blocked;
  assign launch_now = write_done && !blocked;

  // Hidden register beat. Valid and data are registered from the values of
  // the next cycle: a warp's first beat is loaded at DISP_PICK, each later
  // one when the beat before it is taken.
  logic  hidden_load;
  beat_t hidden_next_beat;

  assign hidden_load = (state_q == DISP_PICK)
                     || ((state_q == DISP_WRITE) && hidden_ready && !beat_last);
  assign hidden_next_beat = (state_q == DISP_PICK) ? '0 : beat_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hidden_valid <= 1'b0;
    end else begin
      hidden_valid <= (state_q == DISP_PICK)
                    || ((state_q == DISP_WRITE) && !(hidden_ready && beat_last));
    end
  end

  always_ff @(posedge clk) begin
    if (hidden_load) begin
      for (int l = 0; l < LANES; l++) begin
        hidden_data[l] <= 32'(cur_tid_q[32'(hidden_next_beat)*LANES+l]);
      end
    end
  end

  assign hidden_warp = cur_warp_q;
  assign hidden_beat = beat_q;

  // Kernel-level state
  logic kernel_done_now;

  assign kernel_done_now = (state_q == DISP_DRAIN) && !resident && !l1_writes_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= DISP_IDLE;
      walk_lane_q <= '0;
      all_started_q <= 1'b0;
      next_ctaid_q <= '0;
      kernel_start <= 1'b0;
      kernel_active <= 1'b0;
      kernel_done <= 1'b0;
      cur_cta_q <= '0;
      cur_warp_q <= '0;
      warp_num_q <= '0;
      beat_q <= '0;
      running_id <= '0;
      last_lanes_q <= '0;
      kparam <= '0;
    end else begin
      kernel_start <= 1'b0;
      kernel_done <= kernel_done_now;
      unique case (state_q)
        DISP_IDLE: begin
          walk_lane_q <= '0;
          if (head_valid && icache_idle) begin
            kparam <= head_param;
            running_id <= head_id;
            last_lanes_q <= head_last_lanes;
            kernel_start <= 1'b1;
            kernel_active <= 1'b1;
            all_started_q <= 1'b0;
            next_ctaid_q <= '0;
            state_q <= DISP_PREPARE;
          end
        end
        DISP_PREPARE: begin
          walk_lane_q <= walk_lane_q + 1'b1;
          if (walk_lane_q[LANE_W]) begin
            state_q <= DISP_RUN;
          end
        end
        DISP_RUN: begin
          if (all_started_q) begin
            state_q <= DISP_DRAIN;
          end else if (start_cta) begin
            cur_cta_q <= cta_pick;
            warp_num_q <= '0;
            all_started_q <= last_cta;
            if (next_ctaid_q.x != kparam.grid_x - 1'b1) begin
              next_ctaid_q.x <= next_ctaid_q.x + 1'b1;
            end else begin
              next_ctaid_q.x <= '0;
              if (next_ctaid_q.y != kparam.grid_y - 1'b1) begin
                next_ctaid_q.y <= next_ctaid_q.y + 1'b1;
              end else begin
                next_ctaid_q.y <= '0;
                next_ctaid_q.z <= next_ctaid_q.z + 1'b1;
              end
            end
            state_q <= DISP_PICK;
          end
        end
        DISP_PICK: begin
          cur_warp_q <= warp_pick;
          beat_q <= '0;
          state_q <= DISP_WRITE;
        end
        DISP_WRITE: begin
          if (hidden_ready) begin
            beat_q <= beat_q + 1'b1;
            if (beat_last) begin
              warp_num_q <= warp_num_q + 1'b1;
              state_q <= (abort || warp_last) ? DISP_RUN : DISP_PICK;
            end
          end
        end
        DISP_DRAIN: begin
          if (kernel_done_now) begin
            kernel_active <= 1'b0;
            state_q <= DISP_IDLE;
          end
        end
        default: state_q <= DISP_IDLE;
      endcase
    end
  end

  assign pop = kernel_done_now;

  // Lane indices of the warp being written
  always_ff @(posedge clk) begin
    if (start_cta) begin
      cur_tid_q <= base_tid_q;
    end else if (launch_now) begin
      cur_tid_q <= next_tid;
    end
  end

  // Launch pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_valid <= 1'b0;
    end else begin
      launch_valid <= launch_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      launch_warp <= '0;
      launch_cta <= '0;
      launch_pc <= '0;
      launch_mask <= '0;
    end else if (launch_now) begin
      launch_warp <= cur_warp_q;
      launch_cta <= cur_cta_q;
      launch_pc <= kparam.entry_pc;
      if (warp_last && (last_lanes_q != '0)) begin
        launch_mask <= (mask_t'(1) << last_lanes_q) - 1'b1;
      end else begin
        launch_mask <= '1;
      end
    end
  end

  // Warp slots
  logic            done_hit;
  cta_t            done_cta;
  logic [5:0]      abort_count;

  assign done_hit = done_valid && warp_valid[done_warp];
  assign done_cta = warp_cta[done_warp];
  assign abort_count = warps_per_cta - warp_num_q;

  logic [WARPS-1:0] warp_valid_next;
  cta_t [WARPS-1:0] warp_cta_next;

  always_comb begin
    warp_valid_next = warp_valid;
    warp_cta_next = warp_cta;
    for (int s = 0; s < WARPS; s++) begin
      if (done_hit && (done_warp == warp_t'(s))) begin
        warp_valid_next[s] = 1'b0;
      end
    end
    if (launch_now) begin
      warp_valid_next[cur_warp_q] = 1'b1;
    end
    if (state_q == DISP_PICK) begin
      warp_cta_next[warp_pick] = cur_cta_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warp_busy <= '0;
      warp_valid <= '0;
      free_warps <= '0;
    end else begin
      warp_valid <= warp_valid_next;
      for (int s = 0; s < WARPS; s++) begin
        if (done_hit && (done_warp == warp_t'(s))) begin
          warp_busy[s] <= 1'b0;
        end
      end
      if (state_q == DISP_PICK) begin
        warp_busy[warp_pick] <= 1'b1;
      end
      if (abort) begin
        warp_busy[cur_warp_q] <= 1'b0;
      end

      if ((state_q == DISP_IDLE) && head_valid && icache_idle) begin
        free_warps <= '0;
      end else if ((state_q == DISP_PREPARE) && walk_lane_q[LANE_W]) begin
        free_warps <= usable_count;
      end else begin
        free_warps <= free_warps - (start_cta ? COUNT_W'(warps_per_cta) : '0) +
                      COUNT_W'(done_hit) + (abort ? COUNT_W'(abort_count) : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      warp_cta <= '0;
      warp_index <= '0;
    end else begin
      warp_cta <= warp_cta_next;
      if (state_q == DISP_PICK) begin
        warp_index[warp_pick] <= warp_num_q;
      end
    end
  end

  // CTA slots
  logic [CTAS-1:0][5:0] warps_left_q;
  logic [CTAS-1:0][5:0] warps_left_next;
  logic [CTAS-1:0]      cta_end;

  always_comb begin
    for (int c = 0; c < CTAS; c++) begin
      warps_left_next[c] = warps_left_q[c];
      if (done_hit && (done_cta == cta_t'(c))) begin
        warps_left_next[c] = warps_left_next[c] - 1'b1;
      end
      if (abort && (cur_cta_q == cta_t'(c))) begin
        warps_left_next[c] = warps_left_next[c] - abort_count;
      end
      cta_end[c] = cta_busy[c] && (warps_left_next[c] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cta_busy <= '0;
      warps_left_q <= '0;
    end else begin
      warps_left_q <= warps_left_next;
      cta_busy <= cta_busy & ~cta_end;
      if (start_cta) begin
        cta_busy[cta_pick] <= 1'b1;
        warps_left_q[cta_pick] <= warps_per_cta;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cta_id <= '0;
    end else if (start_cta) begin
      cta_id[cta_pick] <= next_ctaid_q;
    end
  end

  assign resident = |cta_busy;

  // Kills, one CTA per cycle in slot order
  logic [CTAS-1:0] fault_hit;
  logic [CTAS-1:0] kill_fire;
  cta_t            kill_pick;

  always_comb begin
    fault_hit = '0;
    for (int i = 0; i < FAULT_SOURCES; i++) begin
      if (fault_valid[i] && fault_warp_valid[i] && warp_valid[fault_warp[i]]) begin
        fault_hit[warp_cta[fault_warp[i]]] = 1'b1;
      end
    end
    kill_pick = '0;
    for (int c = CTAS - 1; c >= 0; c--) begin
      if (kill_pending_q[c]) begin
        kill_pick = cta_t'(c);
      end
    end
    kill_fire = '0;
    if (|kill_pending_q) begin
      kill_fire[kill_pick] = 1'b1;
    end
  end

  // A warp is killed while it is valid and its CTA is killed. The flag is
  // registered from the next values of all three, so it rises with
  // kill_valid as before.
  logic [CTAS-1:0] cta_killed_next;

  assign cta_killed_next = (cta_killed | kill_fire) & ~cta_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kill_pending_q <= '0;
      cta_killed <= '0;
      kill_valid <= 1'b0;
      kill_cta <= '0;
      warp_killed <= '0;
    end else begin
      kill_pending_q <= (kill_pending_q | (fault_hit & ~cta_killed)) & ~kill_fire & ~cta_end;
      cta_killed <= cta_killed_next;
      kill_valid <= |kill_pending_q;
      kill_cta <= kill_pick;
      for (int s = 0; s < WARPS; s++) begin
        warp_killed[s] <= warp_valid_next[s] && cta_killed_next[warp_cta_next[s]];
      end
    end
  end

  // Faulted status of the running kernel
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kernel_faulted <= 1'b0;
    end else if (kernel_start) begin
      kernel_faulted <= 1'b0;
    end else if (kernel_active && (|fault_valid)) begin
      kernel_faulted <= 1'b1;
    end
  end

endmodule
