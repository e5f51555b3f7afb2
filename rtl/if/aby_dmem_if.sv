// Coalesced global accesses from the load-store unit to the L1, one line per request
interface aby_dmem_if;
  import aby_pkg::*;

  logic req_valid;
  logic req_ready;
  dmem_kind_e req_kind;
  lsu_op_e req_op;
  warp_t req_warp;
  logic [DMEM_TAG_W-1:0] req_tag;
  logic [LINE_ADDR_W-1:0] req_line;
  mask_t req_mask;
  logic [THREADS-1:0][LINE_OFF_W-1:0] req_offset;
  warp_data_t req_data;
  warp_data_t req_data2;

  logic resp_valid;
  logic resp_ready;
  logic [DMEM_TAG_W-1:0] resp_tag;
  mask_t resp_mask;
  warp_data_t resp_data;
  logic resp_err;

  logic miss_valid;
  logic [DMEM_TAG_W-1:0] miss_tag;

  modport lsu (
    output req_valid,
    output req_kind,
    output req_op,
    output req_warp,
    output req_tag,
    output req_line,
    output req_mask,
    output req_offset,
    output req_data,
    output req_data2,
    output resp_ready,
    input req_ready,
    input resp_valid,
    input resp_tag,
    input resp_mask,
    input resp_data,
    input resp_err,
    input miss_valid,
    input miss_tag
  );

  modport l1d (
    input req_valid,
    input req_kind,
    input req_op,
    input req_warp,
    input req_tag,
    input req_line,
    input req_mask,
    input req_offset,
    input req_data,
    input req_data2,
    input resp_ready,
    output req_ready,
    output resp_valid,
    output resp_tag,
    output resp_mask,
    output resp_data,
    output resp_err,
    output miss_valid,
    output miss_tag
  );
endinterface
