// Issued instructions from the scheduler to the register path
interface aby_issue_if;
  import aby_pkg::*;

  logic [ISSUE_W-1:0] valid;
  logic [ISSUE_W-1:0] ready;
  issue_t [ISSUE_W-1:0] inst;

  modport src (
    output valid,
    output inst,
    input ready
  );

  modport dst (
    input valid,
    input inst,
    output ready
  );
endinterface
