// Fault report from a unit to the control unit
interface aby_fault_if;
  import aby_pkg::*;

  logic valid;
  fault_e cause;
  logic [31:0] pc;
  logic [4:0] lane;
  logic warp_valid;
  warp_t warp;

  modport src (
    output valid,
    output cause,
    output pc,
    output lane,
    output warp_valid,
    output warp
  );

  modport ctrl (
    input valid,
    input cause,
    input pc,
    input lane,
    input warp_valid,
    input warp
  );
endinterface
