rtl/common/aby_pkg.sv
rtl/if/aby_exec_if.sv
rtl/if/aby_wb_if.sv
rtl/if/aby_fcsr_if.sv
rtl/div/aby_div_round.sv
rtl/div/aby_div_lane.sv
rtl/div/aby_div.sv
rtl/div/aby_div_checker.sv
dv/unit/div/tb_div.sv
