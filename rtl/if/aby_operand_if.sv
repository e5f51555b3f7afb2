// Instructions after RFC lookup, with the data of source hits, to the collectors
interface aby_operand_if;
  import aby_pkg::*;

  logic [ISSUE_W-1:0] valid;
  logic [ISSUE_W-1:0] ready;
  issue_t [ISSUE_W-1:0] inst;
  logic [ISSUE_W-1:0][2:0] hit;
  warp_data_t [ISSUE_W-1:0][2:0] data;

  modport src (
    output valid,
    output inst,
    output hit,
    output data,
    input ready
  );

  modport dst (
    input valid,
    input inst,
    input hit,
    input data,
    output ready
  );
endinterface
