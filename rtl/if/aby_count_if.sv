// Event counts per cycle from the units to the counters
interface aby_count_if;
  import aby_pkg::*;

  logic [7:0] mrf_reads;
  logic [7:0] mrf_writes;
  logic [7:0] bank_conflicts;
  logic [2:0] rfc_hits;
  logic [2:0] rfc_misses;
  logic [2:0] elided;
  logic [1:0] issue_used;
  logic [1:0] issue_idle;
  logic [1:0] fma_issue;
  logic demotion;
  logic [2:0] l1_hits;
  logic [2:0] l1_misses;
  logic smem_replay;

  modport ctrl (
    input mrf_reads,
    input mrf_writes,
    input bank_conflicts,
    input rfc_hits,
    input rfc_misses,
    input elided,
    input issue_used,
    input issue_idle,
    input fma_issue,
    input demotion,
    input l1_hits,
    input l1_misses,
    input smem_replay
  );

  modport mrf (
    output mrf_reads,
    output mrf_writes,
    output bank_conflicts
  );

  modport rfc (
    output rfc_hits,
    output rfc_misses,
    output elided
  );

  modport sched (
    output issue_used,
    output issue_idle,
    output fma_issue,
    output demotion
  );

  modport l1d (
    output l1_hits,
    output l1_misses
  );

  modport lsu (output smem_replay);
endinterface
