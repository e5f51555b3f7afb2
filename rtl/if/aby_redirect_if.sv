// Resolved next PC of a warp from SIMT control to fetch
interface aby_redirect_if;
  import aby_pkg::*;

  logic valid;
  warp_t warp;
  logic [31:0] pc;

  modport simt (
    output valid,
    output warp,
    output pc
  );

  modport fetch (
    input valid,
    input warp,
    input pc
  );
endinterface
