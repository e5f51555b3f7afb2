// Write-queue occupancy per warp, for warp exit and CTA release
interface aby_wq_if;
  import aby_pkg::*;

  logic [WARPS-1:0] busy;

  modport mrf (
    output busy
  );

  modport sched (
    input busy
  );
endinterface
