// Result beat or completion of an instruction from a unit to write-back.
// The write-back stage buffers results and reports a completion a few cycles
// after its last beat, so a long-latency completion (long_done) comes back to
// the unit as retire_long in the cycle that done reports it.
interface aby_wb_if;
  import aby_pkg::*;

  logic valid;
  logic ready;
  warp_t warp;
  seq_t seq;
  logic [31:0] pc;
  mask_t mask;
  reg_t rd;
  logic rd_en;
  logic rd_fp;
  logic wr_en;
  logic fma_acc;
  logic global_load;
  beat_t beat;
  logic last;
  lane_data_t data;
  logic long_done;
  logic retire_long;
  warp_t retire_warp;

  modport unit (
    output valid,
    output warp,
    output seq,
    output pc,
    output mask,
    output rd,
    output rd_en,
    output rd_fp,
    output wr_en,
    output fma_acc,
    output global_load,
    output beat,
    output last,
    output data,
    output long_done,
    input ready,
    input retire_long,
    input retire_warp
  );

  modport wb (
    input valid,
    input warp,
    input seq,
    input pc,
    input mask,
    input rd,
    input rd_en,
    input rd_fp,
    input wr_en,
    input fma_acc,
    input global_load,
    input beat,
    input last,
    input data,
    input long_done,
    output ready,
    output retire_long,
    output retire_warp
  );
endinterface
