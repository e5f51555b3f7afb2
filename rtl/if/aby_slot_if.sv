// RFC slot ownership, demotion flush, kill drop and discarded results between the scheduler and the RFC
interface aby_slot_if;
  import aby_pkg::*;

  logic assign_valid;
  rfc_slot_t assign_slot;
  warp_t assign_warp;
  logic flush_valid;
  logic flush_ready;
  rfc_slot_t flush_slot;
  logic flush_drop;
  logic flush_done;
  rfc_slot_t flush_done_slot;
  logic [WARPS-1:0] discard;

  modport sched (
    output assign_valid,
    output assign_slot,
    output assign_warp,
    output flush_valid,
    output flush_slot,
    output flush_drop,
    input flush_ready,
    input flush_done,
    input flush_done_slot,
    output discard
  );

  modport rfc (
    input assign_valid,
    input assign_slot,
    input assign_warp,
    input flush_valid,
    input flush_slot,
    input flush_drop,
    output flush_ready,
    output flush_done,
    output flush_done_slot,
    input discard
  );
endinterface
