// Per-lane control outcome from the integer lanes to SIMT control, one beat at a time
interface aby_branch_if;
  import aby_pkg::*;

  logic valid;
  warp_t warp;
  alu_op_e op;
  logic [31:0] pc;
  logic [31:0] imm;
  mask_t mask;
  beat_t beat;
  lane_mask_t taken;
  lane_data_t target;

  modport alu (
    output valid,
    output warp,
    output op,
    output pc,
    output imm,
    output mask,
    output beat,
    output taken,
    output target
  );

  modport simt (
    input valid,
    input warp,
    input op,
    input pc,
    input imm,
    input mask,
    input beat,
    input taken,
    input target
  );
endinterface
