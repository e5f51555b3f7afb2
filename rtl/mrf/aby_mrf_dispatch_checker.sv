// Invariants of MRF dispatch, bound into aby_mrf_dispatch
module aby_mrf_dispatch_checker
  import aby_pkg::*;
  import aby_mrf_pkg::*;
#(
  parameter int unsigned HOLDERS = MRF_HOLDERS,
  parameter int unsigned SOURCES = MRF_SOURCES,
  parameter int unsigned UNITS = MRF_UNITS
) (
  input logic                                                clk,
  input logic                                                rst_n,
  input logic        [HOLDERS-1:0]                           hold_valid,
  input issue_t      [HOLDERS-1:0]                           hold_inst,
  input beat_t       [HOLDERS-1:0]                           hold_beat,
  input logic        [HOLDERS-1:0][SOURCES-1:0][BEATS-1:0]   hold_pend,
  input logic        [HOLDERS-1:0][HOLDERS-1:0]              older,
  input logic        [HOLDERS-1:0]                           hold_release,
  input logic        [  UNITS-1:0]                           unit_valid,
  input mrf_holder_t [  UNITS-1:0]                           unit_holder,
  input logic        [  UNITS-1:0]                           unit_ready,
  input logic        [  UNITS-1:0]                           unit_load,
  input logic        [  UNITS-1:0]                           unit_commit,
  input logic        [  UNITS-1:0]                           exec_valid_q,
  input issue_t      [  UNITS-1:0]                           exec_inst_q,
  input beat_t       [  UNITS-1:0]                           exec_beat_q,
  input lane_data_t  [  UNITS-1:0][SOURCES-1:0]              exec_operand_q
);

  // A holder leaves only after all of its reads
  for (genvar h = 0; h < HOLDERS; h++) begin : g_holder
    assert property (@(posedge clk) disable iff (!rst_n) hold_release[h] |-> hold_pend[h] == '0)
    else $error("aby_mrf: holder %0d released with reads pending", h);
  end

  // Beats of an instruction reach a unit in order and back to back
  logic [UNITS-1:0] more_q;
  mrf_holder_t [UNITS-1:0] last_holder_q;
  beat_t [UNITS-1:0] last_beat_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      more_q <= '0;
    end else begin
      for (int u = 0; u < UNITS; u++) begin
        if (unit_commit[u]) begin
          more_q[u] <= int'(hold_beat[unit_holder[u]]) != BEATS - 1;
          last_holder_q[u] <= unit_holder[u];
          last_beat_q[u] <= hold_beat[unit_holder[u]];
        end
      end
    end
  end

  for (genvar u = 0; u < UNITS; u++) begin : g_unit
    // Issue order within a warp among the holders
    for (genvar k = 0; k < HOLDERS; k++) begin : g_older
      assert property (@(posedge clk) disable iff (!rst_n)
        unit_valid[u] && k != int'(unit_holder[u]) && hold_valid[k] &&
        hold_inst[k].warp == hold_inst[unit_holder[u]].warp |-> !older[k][unit_holder[u]])
      else $error("aby_mrf: unit %0d dispatch passes an older instruction of its warp", u);
    end

    // A picked holder is held, has its reads and is for this unit
    assert property (@(posedge clk) disable iff (!rst_n)
      unit_valid[u] |-> hold_valid[unit_holder[u]] && hold_pend[unit_holder[u]] == '0 &&
                        int'(hold_inst[unit_holder[u]].uop.unit) == u)
    else $error("aby_mrf: unit %0d picked holder %0d out of turn", u, unit_holder[u]);

    // The dispatch flops are loaded only when empty or taken in the cycle
    assert property (@(posedge clk) disable iff (!rst_n)
      unit_load[u] |-> unit_valid[u] && (!exec_valid_q[u] || unit_ready[u]))
    else $error("aby_mrf: unit %0d dispatch flops overwritten", u);
    assert property (@(posedge clk) disable iff (!rst_n) unit_commit[u] |-> unit_load[u])
    else $error("aby_mrf: unit %0d beat made valid without a load", u);

    // A refused beat is offered again, unchanged
    assert property (@(posedge clk) disable iff (!rst_n)
      exec_valid_q[u] && !unit_ready[u] |=> exec_valid_q[u] && $stable(exec_inst_q[u]) &&
                                            $stable(exec_beat_q[u]) && $stable(exec_operand_q[u]))
    else $error("aby_mrf: unit %0d beat changed or withdrawn under a refused offer", u);

    assert property (@(posedge clk) disable iff (!rst_n)
      unit_commit[u] && more_q[u] |-> unit_holder[u] == last_holder_q[u] &&
                                    hold_beat[unit_holder[u]] == last_beat_q[u] + 1'b1)
    else $error("aby_mrf: unit %0d beat of another instruction between two beats", u);

    // Two units never hold beats of one warp, so a warp reaches the units in
    // issue order
    for (genvar v = u + 1; v < UNITS; v++) begin : g_other
      assert property (@(posedge clk) disable iff (!rst_n)
        exec_valid_q[u] && exec_valid_q[v] |-> exec_inst_q[u].warp != exec_inst_q[v].warp)
      else $error("aby_mrf: units %0d and %0d hold beats of warp %0d", u, v, exec_inst_q[u].warp);
    end
  end

  // verilator lint_off UNUSEDSIGNAL
  logic refused;
  logic load_behind;
  logic load_held;

  assign refused = |(exec_valid_q & ~unit_ready);
  assign load_behind = |(unit_commit & exec_valid_q);
  assign load_held = |(unit_load & ~unit_commit);

  covergroup dispatch_cover @(posedge clk);
    option.per_instance = 0;
    refused_beat: coverpoint refused iff (rst_n) {bins hit = {1'b1};}
    load_while_taken: coverpoint load_behind iff (rst_n) {bins hit = {1'b1};}
    load_held_for_order: coverpoint load_held iff (rst_n) {bins hit = {1'b1};}
  endgroup

  dispatch_cover cover_dispatch = new();
  // verilator lint_on UNUSEDSIGNAL

endmodule

bind aby_mrf_dispatch aby_mrf_dispatch_checker u_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .hold_valid    (hold_valid),
  .hold_inst     (hold_inst),
  .hold_beat     (hold_beat),
  .hold_pend     (hold_pend),
  .older         (older),
  .hold_release  (hold_release),
  .unit_valid    (unit_valid),
  .unit_holder   (unit_holder),
  .unit_ready    (unit_ready),
  .unit_load     (unit_load),
  .unit_commit   (unit_commit),
  .exec_valid_q  (exec_valid_q),
  .exec_inst_q   (exec_inst_q),
  .exec_beat_q   (exec_beat_q),
  .exec_operand_q(exec_operand_q)
);
