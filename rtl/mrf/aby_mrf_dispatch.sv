// Dispatch from the holders to the four units. Each unit picks the oldest
// holder whose reads are done and that has no older work of its warp waiting,
// selects its operands (straight from the banks for reads returning in that
// cycle) and loads them into the unit's dispatch flops, which drive the exec
// port. A holder leaves when its last beat is loaded.
module aby_mrf_dispatch
  import aby_pkg::*;
  import aby_mrf_pkg::*;
(
  input logic clk,
  input logic rst_n,
  input logic [MRF_HOLDERS-1:0] hold_valid,
  input issue_t [MRF_HOLDERS-1:0] hold_inst,
  input beat_t [MRF_HOLDERS-1:0] hold_beat,
  input logic [MRF_HOLDERS-1:0][MRF_SOURCES-1:0][BEATS-1:0] hold_pend,
  input warp_data_t [MRF_HOLDERS-1:0][MRF_SOURCES-1:0] hold_data,
  input logic [MRF_HOLDERS-1:0][MRF_HOLDERS-1:0] older,
  input logic [MRF_BANKS-1:0] ret_valid,
  input mrf_holder_t [MRF_BANKS-1:0] ret_holder,
  input logic [MRF_BANKS-1:0][MRF_SOURCE_W-1:0] ret_source,
  input beat_t [MRF_BANKS-1:0] ret_beat,
  input lane_data_t [MRF_BANKS-1:0] bank_rdata,
  aby_exec_if.src exec_alu,
  aby_exec_if.src exec_fpu,
  aby_exec_if.src exec_div,
  aby_exec_if.src exec_lsu,
  output logic [MRF_HOLDERS-1:0] eligible,
  output logic [MRF_UNITS-1:0] unit_valid,
  output mrf_holder_t [MRF_UNITS-1:0] unit_holder,
  output logic [MRF_UNITS-1:0] unit_ready,
  output logic [MRF_HOLDERS-1:0] hold_release,
  output logic [MRF_HOLDERS-1:0] hold_advance,
  output logic exec_lsu_busy,
  output warp_t exec_lsu_warp
);

  localparam int unsigned HOLDERS = MRF_HOLDERS;
  localparam int unsigned SOURCES = MRF_SOURCES;
  localparam int unsigned UNITS = MRF_UNITS;

  logic [MRF_UNITS-1:0] exec_valid_q;
  logic [MRF_UNITS-1:0] exec_refused_q;
  issue_t [MRF_UNITS-1:0] exec_inst_q;
  beat_t [MRF_UNITS-1:0] exec_beat_q;
  lane_data_t [MRF_UNITS-1:0][MRF_SOURCES-1:0] exec_operand_q;
  logic [MRF_UNITS-1:0] lock_valid;
  mrf_holder_t [MRF_UNITS-1:0] lock_holder;
  logic [MRF_UNITS-1:0] unit_load;
  logic [MRF_UNITS-1:0] unit_commit;
  lane_data_t [MRF_UNITS-1:0][MRF_SOURCES-1:0] unit_operand;
  issue_t [MRF_UNITS-1:0] unit_inst;
  beat_t [MRF_UNITS-1:0] unit_beat;

  assign unit_ready = {exec_lsu.ready, exec_div.ready, exec_fpu.ready, exec_alu.ready};

  // Older beats of a holder's warp in another unit's dispatch flops
  logic [MRF_HOLDERS-1:0][MRF_UNITS-1:0] behind;

  always_comb begin
    for (int h = 0; h < HOLDERS; h++) begin
      for (int u = 0; u < UNITS; u++) begin
        behind[h][u] = exec_valid_q[u] && exec_inst_q[u].warp == hold_inst[h].warp &&
                       int'(hold_inst[h].uop.unit) != u;
      end
    end
  end

  // Issue order per warp among the holders. A holder behind a beat that its
  // unit has already refused once is left out of the pick, so that a unit
  // that refuses for long (the load-store unit behind a full queue) does not
  // keep another unit picking a holder that cannot go.
  always_comb begin
    for (int h = 0; h < HOLDERS; h++) begin
      eligible[h] = hold_valid[h] && !(|hold_pend[h]) && !(|(behind[h] & exec_refused_q));
      for (int k = 0; k < HOLDERS; k++) begin
        if (k != h && hold_valid[k] && older[k][h] && hold_inst[k].warp == hold_inst[h].warp) begin
          eligible[h] = 1'b0;
        end
      end
    end
  end

  // Oldest eligible holder per unit, the locked one between beats. At most
  // one holder is picked, so its number is an OR.
  logic [MRF_UNITS-1:0][MRF_HOLDERS-1:0] pick;

  always_comb begin
    unit_valid  = '0;
    unit_holder = '0;
    for (int u = 0; u < UNITS; u++) begin
      for (int h = 0; h < HOLDERS; h++) begin
        pick[u][h] = eligible[h] && int'(hold_inst[h].uop.unit) == u &&
                     (!lock_valid[u] || lock_holder[u] == mrf_holder_t'(h));
        for (int k = 0; k < HOLDERS; k++) begin
          if (k != h && eligible[k] && int'(hold_inst[k].uop.unit) == u && older[k][h] &&
              (!lock_valid[u] || lock_holder[u] == mrf_holder_t'(k))) begin
            pick[u][h] = 1'b0;
          end
        end
        if (pick[u][h]) begin
          unit_holder[u] = unit_holder[u] | mrf_holder_t'(h);
        end
      end
      unit_valid[u] = |pick[u];
    end
  end

  // Loads into the dispatch flops. A beat whose warp still has an older beat
  // in another unit's flops is loaded but left invalid unless that beat is
  // taken in the same cycle, so that a warp reaches the units in issue order
  // and the ready reaches only the valid and holder flops.
  logic [MRF_UNITS-1:0] order_hold;

  always_comb begin
    hold_release = '0;
    hold_advance = '0;
    for (int u = 0; u < UNITS; u++) begin
      unit_load[u] = unit_valid[u] && (!exec_valid_q[u] || unit_ready[u]);
      order_hold[u] = 1'b0;
      for (int h = 0; h < HOLDERS; h++) begin
        if (pick[u][h] && (|(behind[h] & ~unit_ready))) begin
          order_hold[u] = 1'b1;
        end
      end
      unit_commit[u] = unit_load[u] && !order_hold[u];
      for (int h = 0; h < HOLDERS; h++) begin
        if (unit_commit[u] && pick[u][h]) begin
          if (int'(hold_beat[h]) == BEATS - 1) begin
            hold_release[h] = 1'b1;
          end else begin
            hold_advance[h] = 1'b1;
          end
        end
      end
    end
  end

  // A unit stays with its holder between beats
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_valid  <= '0;
      lock_holder <= '0;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        if (unit_commit[u]) begin
          lock_valid[u]  <= int'(unit_beat[u]) != BEATS - 1;
          lock_holder[u] <= unit_holder[u];
        end
      end
    end
  end

  // Operand select. Every source whose read of the picked beat returns in
  // this cycle, from whichever bank, takes the bank data around the holder
  // register, which is written at the end of the same cycle.
  always_comb begin
    for (int u = 0; u < UNITS; u++) begin
      unit_inst[u] = '0;
      unit_beat[u] = '0;
      for (int h = 0; h < HOLDERS; h++) begin
        if (pick[u][h]) begin
          unit_inst[u] = unit_inst[u] | hold_inst[h];
          unit_beat[u] = unit_beat[u] | hold_beat[h];
        end
      end
      for (int j = 0; j < SOURCES; j++) begin
        logic bypass;
        lane_data_t held;
        lane_data_t returned;
        bypass = 1'b0;
        held = '0;
        returned = '0;
        for (int h = 0; h < HOLDERS; h++) begin
          if (pick[u][h]) begin
            held = held | beat_data_slice(hold_data[h][j], hold_beat[h]);
          end
        end
        for (int b = 0; b < MRF_BANKS; b++) begin
          if (ret_valid[b] && pick[u][ret_holder[b]] && ret_source[b] == MRF_SOURCE_W'(j) &&
              ret_beat[b] == hold_beat[ret_holder[b]]) begin
            bypass = 1'b1;
            returned = returned | bank_rdata[b];
          end
        end
        unit_operand[u][j] = bypass ? returned : held;
      end
    end
  end

  // Dispatch flops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      exec_valid_q <= '0;
      exec_refused_q <= '0;
    end else begin
      exec_valid_q <= unit_commit | (exec_valid_q & ~unit_ready);
      exec_refused_q <= exec_valid_q & ~unit_ready;
    end
  end

  always_ff @(posedge clk) begin
    for (int u = 0; u < UNITS; u++) begin
      if (unit_load[u]) begin
        exec_inst_q[u]    <= unit_inst[u];
        exec_beat_q[u]    <= unit_beat[u];
        exec_operand_q[u] <= unit_operand[u];
      end
    end
  end

  assign exec_lsu_busy = exec_valid_q[int'(UNIT_LSU)];
  assign exec_lsu_warp = exec_inst_q[int'(UNIT_LSU)].warp;

  // Exec ports
  assign exec_alu.valid = exec_valid_q[0];
  assign exec_alu.inst = exec_inst_q[0];
  assign exec_alu.beat = exec_beat_q[0];
  assign exec_alu.a = exec_operand_q[0][0];
  assign exec_alu.b = exec_operand_q[0][1];
  assign exec_alu.c = exec_operand_q[0][2];

  assign exec_fpu.valid = exec_valid_q[1];
  assign exec_fpu.inst = exec_inst_q[1];
  assign exec_fpu.beat = exec_beat_q[1];
  assign exec_fpu.a = exec_operand_q[1][0];
  assign exec_fpu.b = exec_operand_q[1][1];
  assign exec_fpu.c = exec_operand_q[1][2];

  assign exec_div.valid = exec_valid_q[2];
  assign exec_div.inst = exec_inst_q[2];
  assign exec_div.beat = exec_beat_q[2];
  assign exec_div.a = exec_operand_q[2][0];
  assign exec_div.b = exec_operand_q[2][1];
  assign exec_div.c = exec_operand_q[2][2];

  assign exec_lsu.valid = exec_valid_q[3];
  assign exec_lsu.inst = exec_inst_q[3];
  assign exec_lsu.beat = exec_beat_q[3];
  assign exec_lsu.a = exec_operand_q[3][0];
  assign exec_lsu.b = exec_operand_q[3][1];
  assign exec_lsu.c = exec_operand_q[3][2];

endmodule
