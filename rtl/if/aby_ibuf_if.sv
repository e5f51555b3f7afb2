// Instruction buffer heads from fetch to the scheduler
interface aby_ibuf_if;
  import aby_pkg::*;

  logic [WARPS-1:0] head_valid;
  uop_t [WARPS-1:0] head;
  logic [ISSUE_W-1:0] pop_valid;
  warp_t [ISSUE_W-1:0] pop_warp;
  logic [WARPS-1:0] active;

  modport fetch (
    output head_valid,
    output head,
    input pop_valid,
    input pop_warp,
    input active
  );

  modport sched (
    input head_valid,
    input head,
    output pop_valid,
    output pop_warp,
    output active
  );
endinterface
