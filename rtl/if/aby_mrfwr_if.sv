// One beat of a warp register write into the MRF write queue
interface aby_mrfwr_if;
  import aby_pkg::*;

  logic valid;
  logic ready;
  warp_t warp;
  reg_t rd;
  beat_t beat;
  lane_mask_t mask;
  lane_data_t data;
  seq_t seq;
  mrfwr_cause_e cause;

  modport src (
    output valid,
    output warp,
    output rd,
    output beat,
    output mask,
    output data,
    output seq,
    output cause,
    input ready
  );

  modport dst (
    input valid,
    input warp,
    input rd,
    input beat,
    input mask,
    input data,
    input seq,
    input cause,
    output ready
  );
endinterface
