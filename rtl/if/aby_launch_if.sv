// Warp launch from the control unit and warp end back to it
interface aby_launch_if;
  import aby_pkg::*;

  logic valid;
  warp_t warp;
  cta_t cta;
  logic [31:0] pc;
  mask_t mask;
  logic done_valid;
  warp_t done_warp;

  modport ctrl (
    output valid,
    output warp,
    output cta,
    output pc,
    output mask,
    input done_valid,
    input done_warp
  );

  modport sched (
    input valid,
    input warp,
    input cta,
    input pc,
    input mask,
    output done_valid,
    output done_warp
  );

  modport sink (
    input valid,
    input warp,
    input cta,
    input pc,
    input mask
  );
endinterface
