// Warp masks and control resolution between SIMT control and the scheduler
interface aby_simt_if;
  import aby_pkg::*;

  mask_t [WARPS-1:0] active_mask;
  logic resolve_valid;
  warp_t resolve_warp;
  logic [WARPS-1:0] bar_wait;
  logic exit_valid;
  warp_t exit_warp;

  modport simt (
    output active_mask,
    output resolve_valid,
    output resolve_warp,
    output bar_wait,
    output exit_valid,
    output exit_warp
  );

  modport sched (
    input active_mask,
    input resolve_valid,
    input resolve_warp,
    input bar_wait,
    input exit_valid,
    input exit_warp
  );
endinterface
