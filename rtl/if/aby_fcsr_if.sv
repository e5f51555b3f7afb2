// Per-thread rounding mode lookup and flag accumulation between the divider and the fcsr owner
interface aby_fcsr_if;
  import aby_pkg::*;

  warp_t frm_warp;
  logic [THREADS-1:0][2:0] frm;
  logic flags_valid;
  warp_t flags_warp;
  beat_t flags_beat;
  lane_mask_t flags_mask;
  lane_flags_t flags;

  modport owner (
    input frm_warp,
    output frm,
    input flags_valid,
    input flags_warp,
    input flags_beat,
    input flags_mask,
    input flags
  );

  modport user (
    output frm_warp,
    input frm,
    output flags_valid,
    output flags_warp,
    output flags_beat,
    output flags_mask,
    output flags
  );
endinterface
