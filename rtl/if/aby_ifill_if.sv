// Instruction cache line fills through the L1's MSHR file
interface aby_ifill_if;
  import aby_pkg::*;

  logic req_valid;
  logic req_ready;
  logic [LINE_ADDR_W-1:0] req_line;
  logic resp_valid;
  logic [1:0] resp_beat;
  logic [AXI_DATA_W-1:0] resp_data;
  logic resp_last;
  logic resp_err;

  modport fetch (
    output req_valid,
    output req_line,
    input req_ready,
    input resp_valid,
    input resp_beat,
    input resp_data,
    input resp_last,
    input resp_err
  );

  modport l1d (
    input req_valid,
    input req_line,
    output req_ready,
    output resp_valid,
    output resp_beat,
    output resp_data,
    output resp_last,
    output resp_err
  );
endinterface
