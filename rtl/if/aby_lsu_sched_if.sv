// Address-check completion, completion kind and long-latency marks from the load-store unit to the scheduler
interface aby_lsu_sched_if;
  import aby_pkg::*;

  logic check_valid;
  warp_t check_warp;
  logic check_fault;
  logic check_long;
  logic done_long;
  warp_t done_long_warp;
  logic mark_valid;
  warp_t mark_warp;
  reg_t mark_rd;

  modport lsu (
    output check_valid,
    output check_warp,
    output check_fault,
    output check_long,
    output done_long,
    output done_long_warp,
    output mark_valid,
    output mark_warp,
    output mark_rd
  );

  modport sched (
    input check_valid,
    input check_warp,
    input check_fault,
    input check_long,
    input done_long,
    input done_long_warp,
    input mark_valid,
    input mark_warp,
    input mark_rd
  );
endinterface
