// Debug halt state and register reads
interface aby_debug_if;
  import aby_pkg::*;

  logic halted;
  warp_t sel_warp;
  reg_t sel_reg;
  logic [4:0] sel_lane;
  logic rd_req;
  logic rd_valid;
  logic [31:0] rd_data;
  logic [31:0] pc;
  mask_t active;
  mask_t live;

  modport ctrl (
    input halted,
    output sel_warp,
    output sel_reg,
    output sel_lane,
    output rd_req,
    input rd_valid,
    input rd_data,
    input pc,
    input active,
    input live
  );

  modport sched (
    output halted
  );

  modport mrf (
    input sel_warp,
    input sel_reg,
    input sel_lane,
    input rd_req,
    output rd_valid,
    output rd_data
  );

  modport fetch (
    input sel_warp,
    output pc
  );

  modport simt (
    input sel_warp,
    output active,
    output live
  );
endinterface
