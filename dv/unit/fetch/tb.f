rtl/common/aby_pkg.sv
rtl/common/aby_sram_1p.sv
rtl/if/aby_ctx_if.sv
rtl/if/aby_launch_if.sv
rtl/if/aby_ibuf_if.sv
rtl/if/aby_redirect_if.sv
rtl/if/aby_ifill_if.sv
rtl/if/aby_debug_if.sv
rtl/fetch/aby_fetch_decode.sv
rtl/fetch/aby_fetch_arbiter.sv
rtl/fetch/aby_fetch_icache.sv
rtl/fetch/aby_fetch_ibuf.sv
rtl/fetch/aby_fetch.sv
rtl/fetch/aby_fetch_checker.sv
dv/unit/fetch/tb_fetch_ref_pkg.sv
dv/unit/fetch/tb_fetch.sv
