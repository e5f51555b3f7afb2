# OpenROAD flow configuration for one build (BUILD) and one top module (SYN_TOP)
SYN_DIR   := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
REPO_DIR  := $(abspath $(SYN_DIR)/..)
BUILD     ?= small
SYN_TOP   ?= aby_sm

# A build without its own file list (a reduced layout configuration) takes the
# small build's list with its own configuration package.
FILE_LIST := $(if $(wildcard $(REPO_DIR)/rtl/aby_$(BUILD).f),aby_$(BUILD).f,aby_small.f)
RTL_FILES := $(patsubst rtl/cfg/%/aby_cfg_pkg.sv,rtl/cfg/$(BUILD)/aby_cfg_pkg.sv,\
               $(shell cat $(REPO_DIR)/rtl/$(FILE_LIST)))

export PLATFORM        = asap7
export DESIGN_NAME     = $(SYN_TOP)
export DESIGN_NICKNAME = $(BUILD)_$(SYN_TOP)

# A synthesis-only top (aby_lsu_l1d) sits in syn/ under its own name
export VERILOG_FILES   = $(addprefix $(REPO_DIR)/,$(RTL_FILES)) $(wildcard $(SYN_DIR)/$(SYN_TOP).sv)
export VERILOG_DEFINES = -D ABY_ASAP7
export SDC_FILE        = $(SYN_DIR)/constraints.sdc

# Frontend and mapping. Yosys 0.69 crashed in fsm_extract on the whole SM
# synthesized flat, so the flattened pass runs with -nofsm. The hierarchical
# pass before it still extracts FSMs module by module.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc -nofsm
export ADDER_MAP_FILE     :=

# Lanes and other large submodules are kept as their own modules through
# mapping. ABC then works on one lane at a time, which is many times faster
# than on a whole unit of 32 lanes and gives it a smaller problem to time.
export SYNTH_HIERARCHICAL = 1

# ABC maps for delay against the SDC clock. syn/synth.sh hands the flow a
# script folder in which syn/abc_fast.script stands in for the area script
# (ABC_AREA = 1). It maps once with &nf and computes no structural choices.
# The area script's dch took 65 s on an 11,000-node integer lane, where &nf
# takes 3 s, and did not finish on the RFC's 1.1 million nodes. ABC_AREA=0
# gives the flow's five-pass speed script.
export ABC_CLOCK_PERIOD_IN_PS = 2500
export ABC_AREA ?= 1

# A unit synthesized on its own keeps its interface ports. The frontend
# flattens each one into a port per signal (ctx.kparam), which the SDC
# constrains like any other port.
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# The SFU lanes hold a 1024 x 74 table of constants, which Yosys infers as a
# ROM and builds from logic. The flow's memory limit is raised to that size,
# and syn/check_memories.py then fails any writable array over 4,096 bits.
export SYNTH_MEMORY_MAX_BITS = 75776

# Slow corner first, so that synthesis maps against it
export CORNER         = WC
export CORNERS        = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Macros
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# Floorplan and placement. At 40% utilization and the platform's placement
# density of 0.60, aby_div took 1,105 s in global routing and over an hour in
# detailed routing for 11,300 cells, which points at local congestion. We
# give the cells more room and spread them nearly evenly over it.
export CORE_UTILIZATION ?= 30
export PLACE_DENSITY    ?= 0.45
export TNS_END_PERCENT  = 100

# Repair holds at the fast corner with 20 ps to spare, and setups at the slow one
export HOLD_SLACK_MARGIN  ?= 20
export SETUP_SLACK_MARGIN ?= 0

# Hold is repaired once more on the routed design, timed with extracted wires,
# and the nets it touches are routed again (syn/pnr_route_hold.tcl). The
# router's own variables are cleared in that stage, so these carry our names.
export POST_DETAIL_ROUTE_TCL = $(SYN_DIR)/pnr_route_hold.tcl
export ABY_ROUTE_HOLD_MARGIN ?= 10
export ABY_ROUTE_HOLD_ROUNDS ?= 2

# Detailed routing stops after 24 passes instead of the flow's 64. A run that
# reaches the cap ends with its violations counted and fails sign-off. We keep
# the cap because the units converge within a few passes at this density, and
# the other 40 would only lengthen a run that fails anyway.
export DETAILED_ROUTE_END_ITERATION ?= 24

# Slow-corner setup and fast-corner hold figures for syn/pnr_table.py
export POST_FINAL_REPORT_TCL = $(SYN_DIR)/pnr_corners.tcl
