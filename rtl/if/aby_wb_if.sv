// Result beat or completion of an instruction from a unit to write-back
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
    input ready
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
    output ready
  );
endinterface
