// Dispatch of one beat of an instruction with its operands to a unit
interface aby_exec_if;
  import aby_pkg::*;

  logic valid;
  logic ready;
  issue_t inst;
  beat_t beat;
  lane_data_t a;
  lane_data_t b;
  lane_data_t c;

  modport src (
    output valid,
    output inst,
    output beat,
    output a,
    output b,
    output c,
    input ready
  );

  modport unit (
    input valid,
    input inst,
    input beat,
    input a,
    input b,
    input c,
    output ready
  );
endinterface
