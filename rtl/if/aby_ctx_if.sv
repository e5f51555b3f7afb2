// Kernel context, configuration and CTA control from the control unit
interface aby_ctx_if;
  import aby_pkg::*;

  kparam_t kparam;
  logic kernel_start;
  logic kernel_active;
  logic [WARPS-1:0] warp_valid;
  cta_t [WARPS-1:0] warp_cta;
  logic [WARPS-1:0][5:0] warp_index;
  ctaid_t [CTAS-1:0] cta_id;
  logic [CTAS-1:0][SMEM_ADDR_W-1:0] cta_smem_base;
  logic kill_valid;
  cta_t kill_cta;
  logic [WARPS-1:0] warp_killed;
  logic rfc_bypass;
  logic [ACTIVE_LIMIT_W-1:0] active_limit;
  logic halt_req;
  logic l1_writes_pending;
  logic icache_idle;

  modport ctrl (
    output kparam,
    output kernel_start,
    output kernel_active,
    output warp_valid,
    output warp_cta,
    output warp_index,
    output cta_id,
    output cta_smem_base,
    output kill_valid,
    output kill_cta,
    output warp_killed,
    output rfc_bypass,
    output active_limit,
    output halt_req,
    input l1_writes_pending,
    input icache_idle
  );

  modport unit (
    input kparam,
    input kernel_start,
    input kernel_active,
    input warp_valid,
    input warp_cta,
    input warp_index,
    input cta_id,
    input cta_smem_base,
    input kill_valid,
    input kill_cta,
    input warp_killed,
    input rfc_bypass,
    input active_limit,
    input halt_req
  );

  modport l1d (
    input kparam,
    input kernel_start,
    input warp_killed,
    output l1_writes_pending
  );

  modport fetch (
    input kparam,
    input kernel_start,
    input warp_valid,
    input halt_req,
    output icache_idle
  );
endinterface
