`verilator_config
// Keep one copy of the lane code for all lanes, to cut the C++ build time
no_inline -module "aby_fpu_lane"
no_inline -module "aby_fpu_sfu_lane"
