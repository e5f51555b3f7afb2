// Completed instructions from write-back to the scheduler
interface aby_done_if #(
  parameter int unsigned PORTS = 4
);
  import aby_pkg::*;

  logic [PORTS-1:0] valid;
  warp_t [PORTS-1:0] warp;
  reg_t [PORTS-1:0] rd;
  logic [PORTS-1:0] rd_en;

  modport wb (
    output valid,
    output warp,
    output rd,
    output rd_en
  );

  modport sched (
    input valid,
    input warp,
    input rd,
    input rd_en
  );
endinterface
