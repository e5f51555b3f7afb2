# Aboyne-SM build, lint, elaboration and tests
BUILDS      ?= large small
BUILD_DIR   ?= build
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= $(shell nproc)
UNIT_JOBS   ?= $(shell n=$$(( $(JOBS) / 2 )); [ $$n -ge 1 ] && echo $$n || echo 1)
SEED        ?= 1
# Seed of the random initial state, by default a checksum of SEED, the build and the test
RAND_SEED   ?=

UNIT_TESTS  := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f))))
UNIT_RUNS   := $(foreach b,$(BUILDS),$(foreach t,$(UNIT_TESTS),unit-run-$(b)-$(t)))

VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                       --x-assign unique --x-initial unique -j $(JOBS) -O2 -Iinclude \
                       -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" $(SIM_EXTRA)

.PHONY: all lint lint-reset-guard elab test test-unit test-top isa-check random measure unit model mutants lane-timing formal \
        coverage synth synth-table pnr pnr-table gate-sim gate-cells gate-check-inputs gate-saxpy \
        gate-saxpy-icarus gate-saxpy-verilator \
        gate-reset gate-cost clean

all: lint elab test

# Lint: Verilator -Wall and slang on each build, then the reset guard of the assertions once
lint: $(addprefix lint-,$(BUILDS)) lint-reset-guard

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/aby_$*.f -f rtl/aby_checkers.f --top-module aby_sm
	$(SLANG) -q -f rtl/aby_$*.f -f rtl/aby_checkers.f --top aby_sm

# An assertion that looks back before its first edge must also be disabled by rst_q, the
# registered rst_n, so that it never reads state from a reset edge. The script checks its
# own fixtures first.
RESET_GUARD_FILES := $(wildcard dv/tb/*.sv dv/tb/*.svh)

lint-reset-guard:
	python3 scripts/aby_reset_guard.py --self-test scripts/test/reset_guard
	python3 scripts/aby_reset_guard.py -f rtl/aby_checkers.f $(RESET_GUARD_FILES)

# Elaboration: Yosys reads each build and rejects latches, loops and bad nets
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/$*
	TMPDIR=/tmp BUILD=$* $(YOSYS) -q -l $(BUILD_DIR)/$*/elab.log -c syn/elab.tcl

# Tests: the unit testbenches and top-level tests of both builds, every simulator built once
# with coverage, then the instruction-set cross-check and the coverage report of those same
# runs. The measured targets are outside: make measure.
COV_DIR   := $(BUILD_DIR)/coverage
COV_FLAGS := --coverage-line --coverage-user dv/coverage/aby_cover_bind.sv
# Each C++ compiler of a top-level simulator takes up to 1.5 GB, so the two simulators get a
# third of the jobs each and the unit builds the rest.
SIM_BUILD_JOBS := $(shell n=$$(( ($(JOBS) + 2) / 3 )); [ $$n -ge 1 ] && echo $$n || echo 1)

test:
	@rm -rf $(COV_DIR)/data
	@mkdir -p $(COV_DIR)/data
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -k -j2 test-unit test-top SIM_EXTRA="$(COV_FLAGS) --build-jobs $(SIM_BUILD_JOBS)" \
	  COVERAGE_DATA=$(abspath $(COV_DIR)/data) || status=1; \
	$(MAKE) --no-print-directory isa-check || status=1; \
	$(MAKE) --no-print-directory coverage || status=1; \
	echo "make test took $$(( $$(date +%s) - start )) s with $(JOBS) jobs"; \
	[ $$status -eq 0 ] || { echo "FAIL make test"; exit 1; }

test-unit:
	@$(MAKE) --no-print-directory -k -j$(UNIT_JOBS) $(UNIT_RUNS)

unit-run-%:
	@b=$(word 1,$(subst -, ,$*)); t=$(word 2,$(subst -, ,$*)); \
	if [ -f dv/unit/$$t/builds ] && ! grep -qw $$b dv/unit/$$t/builds; then exit 0; fi; \
	$(MAKE) --no-print-directory unit BUILD=$$b TEST=$$t JOBS=2

unit:
	@mkdir -p $(BUILD_DIR)/$(BUILD)/unit_$(TEST)
	@if [ -x dv/unit/$(TEST)/prepare ]; then dv/unit/$(TEST)/prepare $(BUILD_DIR)/$(BUILD)/unit_$(TEST) $(BUILD); fi
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) rtl/cfg/$(BUILD)/aby_cfg_pkg.sv -f dv/unit/$(TEST)/tb.f \
	  --top-module tb_$(TEST) -Mdir $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/obj > $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/build.log 2>&1 || \
	  { grep -E "%Error" $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/build.log | head -n 20; echo "FAIL unit $(TEST) ($(BUILD)): does not build"; exit 1; }
	@rm -f $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/coverage.dat
	@seed=$(RAND_SEED); \
	[ -n "$$seed" ] || seed=$$(dv/tests/rand_seed $(SEED) $(BUILD) $(TEST)); \
	echo "$$seed" > $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/rand_seed; \
	cd $(BUILD_DIR)/$(BUILD)/unit_$(TEST) && \
	{ echo "random initial state, seed $$seed"; \
	  ./obj/Vtb_$(TEST) +seed=$(SEED) +verilator+rand+reset+2 +verilator+seed+$$seed; } > sim.log 2>&1 || \
	  { tail -n 40 sim.log; echo "FAIL unit $(TEST) ($(BUILD)) seed $$seed"; exit 1; }
	@if [ -n "$(COVERAGE_DATA)" ]; then \
	  cp $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/coverage.dat $(COVERAGE_DATA)/unit_$(BUILD)_$(TEST).dat || \
	  { echo "FAIL unit $(TEST) ($(BUILD)): no coverage data"; exit 1; }; fi
	@seed=$$(cat $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/rand_seed); \
	grep -q "^PASS" $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/sim.log || \
	  { tail -n 40 $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/sim.log; echo "FAIL unit $(TEST) ($(BUILD)) seed $$seed: no PASS line"; exit 1; }; \
	echo "PASS unit $(TEST) ($(BUILD)) seed $$seed"

test-top:
	@if [ -f dv/top.mk ]; then $(MAKE) --no-print-directory -f dv/top.mk BUILDS="$(BUILDS)" SEED=$(SEED); \
	else echo "FAIL top-level tests: dv/top.mk missing"; exit 1; fi

# Targets 1 to 3 on the measurement cases. A missed target prints a MISS line and does not
# fail; a failed run, a wrong result or an unparsed figure does.
measure:
	@$(MAKE) --no-print-directory -f dv/measure.mk BUILDS="$(BUILDS)" BUILD_DIR=$(BUILD_DIR) SEED=$(SEED)

# Single-thread kernels on the reference model and on qemu-riscv32, register by register
isa-check:
	@$(MAKE) --no-print-directory -f dv/top.mk isa-check SEED=$(SEED)

# Random programs of a seed range on both builds (outside CI): make random SEEDS=100-199
random:
	@$(MAKE) --no-print-directory -f dv/top.mk random BUILDS="$(BUILDS)" SEEDS="$(SEEDS)" \
	  RANDGEN_FLAGS="$(RANDGEN_FLAGS)"

# Deliberate one-line faults from dv/mutants/table.tsv, each run on a copy.
# M18 is waived: its loop bound adds an iteration whose indices are out of
# range, which read as zero and write nothing, so the logic is unchanged.
MUTANTS_WAIVED := M18

mutants:
	python3 scripts/mutants.py run --build large --jobs $(UNIT_JOBS) --waived $(MUTANTS_WAIVED)

# Slow-corner timing of the FP lane modules at 2.5 ns (outside CI)
lane-timing:
	syn/lane_timing.sh $(BUILD_DIR)/lane_timing

# Synthesis with the stock flow and slow-corner timing (outside CI). The small
# build is synthesized whole and the large build unit by unit. Either list can
# name units instead, and aby_lsu_l1d (syn/aby_lsu_l1d.sv) times the load-store
# unit and the L1 together. SYN_TIMING=0 stops after synthesis and leaves out
# the table, which fails on any run without a report and on negative setup slack.
#
# Each run is a synthesis step and then a timing step, and up to SYN_JOBS steps
# go at once, as long as their memory adds up to no more than SYN_BUDGET_GB. A
# step takes SYN_MEMORY_GB or STA_MEMORY_GB unless SYN_MEMORY gives its run its
# own (build/top:synthesis:timing), and the timing step is stopped if it grows
# past its figure. Either figure given on the command line or in the
# environment applies to every run instead.
SYN_UNITS     := aby_sched aby_rfc aby_mrf aby_fetch aby_simt aby_alu aby_fpu aby_div aby_lsu \
                 aby_l1d aby_ctrl
SYN_SMALL     ?= aby_sm
SYN_LARGE     ?= $(SYN_UNITS)
SYN_JOBS      ?= 3
SYN_BUDGET_GB ?= 20
SYN_MEMORY_GB ?= 2
STA_MEMORY_GB ?= 4
SYN_MEMORY    ?= small/aby_sm:8:20 large/aby_alu:4:6 large/aby_lsu:6:10 large/aby_l1d:6:10 \
                 large/aby_fpu:6:10 large/aby_mrf:6:12 large/aby_rfc:6:12
SYN_DIR       := $(BUILD_DIR)/synth
SYN_RUNS      := $(addprefix small/,$(SYN_SMALL)) $(addprefix large/,$(SYN_LARGE))
SYN_OWN       := $(if $(filter command environment%,$(origin SYN_MEMORY_GB) $(origin STA_MEMORY_GB)),,$(SYN_MEMORY))

synth:
	@failed=; \
	python3 syn/batch.py synth $(SYN_DIR) $(SYN_RUNS) --jobs $(SYN_JOBS) --budget-gb $(SYN_BUDGET_GB) \
	  --memory-gb $(SYN_MEMORY_GB) $(STA_MEMORY_GB) --memory $(SYN_OWN) || failed="$$failed runs"; \
	[ "$${SYN_TIMING:-1}" = 0 ] || $(MAKE) --no-print-directory synth-table || failed="$$failed table"; \
	[ -z "$$failed" ] || { echo "FAIL synth:$$failed"; exit 1; }

synth-table:
	@mkdir -p $(SYN_DIR)
	@python3 syn/timing_table.py --expect $(SYN_RUNS) -- $(wildcard $(SYN_RUNS:%=$(SYN_DIR)/%/timing.rpt)) \
	  > $(SYN_DIR)/TABLE.txt; status=$$?; cat $(SYN_DIR)/TABLE.txt; exit $$status

# Placement and routing with the stock flow (outside CI). No unit fits a run here
# at full size, so every unit is laid out on its own in the reduced configuration
# that PNR_UNITS gives it (unit:configuration, with the run's memory limit in GB
# where it differs from PNR_MEMORY_GB, which overrides it when it is given on
# the command line or in the environment). PNR_TOP=<unit> lays out one unit and
# PNR_BUILD=<configuration> overrides the table, so PNR_BUILD=small PNR_TOP=aby_sm
# is the whole small build. Runs share the machine like those of make synth, and
# each stops at its own memory limit or at PNR_TIME_LIMIT seconds. The table then
# fails unless every layout meets every sign-off criterion.
PNR_UNITS     := aby_sched:layout aby_rfc:narrow aby_mrf:layout aby_fetch:narrow aby_simt:narrow \
                 aby_alu:narrow aby_fpu:narrow aby_div:layout aby_lsu:narrow aby_l1d:layout \
                 aby_ctrl:narrow:12
PNR_TOP       ?=
PNR_BUILD     ?=
PNR_JOBS      ?= 2
PNR_BUDGET_GB ?= 20
PNR_MEMORY_GB ?= 10
PNR_DIR       := $(BUILD_DIR)/pnr
pnr_field      = $(word $(2),$(subst :, ,$(1)))
pnr_build      = $(or $(PNR_BUILD),$(call pnr_field,$(filter $(1):%,$(PNR_UNITS)),2),unlisted)
PNR_TOPS      := $(or $(PNR_TOP),$(foreach unit,$(PNR_UNITS),$(call pnr_field,$(unit),1)))
PNR_RUNS      := $(foreach top,$(PNR_TOPS),$(call pnr_build,$(top))/$(top))
PNR_OWN       := $(if $(filter command environment%,$(origin PNR_MEMORY_GB)),,\
                   $(foreach unit,$(PNR_UNITS),$(if $(call pnr_field,$(unit),3),\
                     $(call pnr_field,$(unit),1):$(call pnr_field,$(unit),3))))

pnr:
	@case " $(PNR_RUNS)" in *" unlisted/"*) echo "FAIL pnr: a top outside PNR_UNITS needs PNR_BUILD"; exit 1 ;; esac
	@failed=; \
	python3 syn/batch.py pnr $(PNR_DIR) $(PNR_RUNS) --jobs $(PNR_JOBS) --budget-gb $(PNR_BUDGET_GB) \
	  --memory-gb $(PNR_MEMORY_GB) --memory $(PNR_OWN) || failed="$$failed runs"; \
	$(MAKE) --no-print-directory pnr-table || failed="$$failed table"; \
	[ -z "$$failed" ] || { echo "FAIL pnr:$$failed"; exit 1; }

pnr-table:
	@mkdir -p $(PNR_DIR)
	@python3 syn/pnr_table.py --runs $(PNR_DIR) $(PNR_RUNS) > $(PNR_DIR)/TABLE.txt; \
	  status=$$?; cat $(PNR_DIR)/TABLE.txt; exit $$status

# Gate-level runs of a synthesized aby_sm (after make synth): one top-level case
# against the model's final memory, and reset from unknown state, both in Icarus
# by default. GATE_SIM=verilator runs the case in Verilator instead, which does
# not fit this machine for the whole SM. GATE_NETLIST picks the netlist, by
# default the small build's.
# dv/gate/aby_gate_expand.py rewrites every standard cell as its logic, with the
# combinational functions read from the platform's Liberty files and the flops,
# latches and clock gates from dv/gate/aby_gate_cells.v, because the platform's
# own cell models simulate in neither tool. Icarus gets every cell as a UDP
# instead (dv/gate/aby_gate_primitives.v for the sequential ones), which it
# compiles in a third of the time and under half the memory of the assignments.
GATE_DIR     ?= $(BUILD_DIR)/gate
GATE_NETLIST ?= $(SYN_DIR)/small/aby_sm/results/asap7/small_aby_sm/base/1_2_yosys.v
GATE_CASE    ?= saxpy
GATE_SIM     ?= icarus
GATE_TOP_DIR := $(BUILD_DIR)/small/top
GATE_JOBS    ?= 4
GATE_LIBERTY  = $(FLOW_HOME)/platforms/asap7/lib/NLDM
GATE_EXPAND   = python3 dv/gate/aby_gate_expand.py --liberty-dir $(GATE_LIBERTY) --cells dv/gate/aby_gate_cells.v
GATE_SOURCES := dv/gate/aby_gate_expand.py dv/gate/aby_gate_cells.v
GATE_TIME    := /usr/bin/time -f "%e %M"
GATE_PROGRESS ?= 500
GATE_MAX_CYCLES ?=
# Yosys writes a wide port connection as one concatenation on one line, which can
# pass the preprocessor's default limit of 40,000 tokens. The C++ is compiled
# unoptimized and in many groups, so that the compilers run in parallel and each
# stays small. Modules of at least GATE_BLOCK_CELLS cells become hierarchical
# blocks, which Verilator compiles one by one and links. Every Verilator process
# still reads the whole netlist. GATE_BLOCK_CELLS=0 gives one model.
GATE_BLOCK_CELLS ?= 20000
GATE_VERILATOR_FLAGS := --binary --timing -Wno-fatal -Wno-lint -Wno-style \
                        --x-assign unique --x-initial unique -j $(GATE_JOBS) -O1 \
                        --preproc-token-limit 2000000 --output-groups 64 \
                        $(if $(filter-out 0,$(GATE_BLOCK_CELLS)),--hierarchical) \
                        -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0"

gate-sim: gate-cells gate-reset gate-saxpy

# Every cell rewrite against Yosys's reading of the Liberty files, and the UDPs
# against the assignments over 0, 1 and x, in about three minutes
gate-cells:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate: FLOW_HOME must point at the OpenROAD flow"; exit 1; }
	@TMPDIR=/tmp python3 dv/gate/aby_gate_cells_check.py --liberty-dir $(GATE_LIBERTY) --cells dv/gate/aby_gate_cells.v \
	  --primitives dv/gate/aby_gate_primitives.v $(GATE_DIR)/cells

gate-check-inputs:
	@test -n "$(FLOW_HOME)" || { echo "FAIL gate: FLOW_HOME must point at the OpenROAD flow"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "FAIL gate: no netlist $(GATE_NETLIST), run make synth"; exit 1; }

# Each step prints its wall-clock time and peak memory
$(GATE_DIR)/aby_sm_expanded.v: $(GATE_NETLIST) $(GATE_SOURCES)
	@mkdir -p $(GATE_DIR)
	@$(GATE_TIME) -o $(GATE_DIR)/expand.time $(GATE_EXPAND) --block-cells $(GATE_BLOCK_CELLS) \
	  $(GATE_NETLIST) $@.tmp > $(GATE_DIR)/expand.log 2>&1 || \
	  { tail -n 5 $(GATE_DIR)/expand.log; echo "FAIL gate: netlist not expanded"; exit 1; }
	@set -- $$(tail -n 1 $(GATE_DIR)/expand.time); t=$$1; m=$$2; echo "gate: cells expanded in $$t s, $$((m / 1024)) MB peak"
	@mv $@.tmp $@

$(GATE_DIR)/aby_sm_udp.v: $(GATE_NETLIST) $(GATE_SOURCES)
	@mkdir -p $(GATE_DIR)
	@$(GATE_TIME) -o $(GATE_DIR)/udp.time $(GATE_EXPAND) --primitives $(GATE_DIR)/aby_sm_udp_cells.v \
	  $(GATE_NETLIST) $@.tmp > $(GATE_DIR)/udp.log 2>&1 || \
	  { tail -n 5 $(GATE_DIR)/udp.log; echo "FAIL gate: netlist not written as UDPs"; exit 1; }
	@set -- $$(tail -n 1 $(GATE_DIR)/udp.time); t=$$1; m=$$2; echo "gate: cells written as UDPs in $$t s, $$((m / 1024)) MB peak"
	@mv $@.tmp $@

gate-saxpy: gate-saxpy-$(GATE_SIM)

# The case's memory and launch registers are written to files for the Icarus
# testbench, which has no DPI, and its final memory is checked against a model
# run afterwards. The simulator itself does not depend on the case.
GATE_MODEL_SRC := dv/model/aby_model.c dv/model/aby_fp.c dv/model/aby_mem.c dv/model/aby_case.c \
                  dv/model/aby_golden.c
GATE_RUN_DIR   := $(GATE_DIR)/$(GATE_CASE)_icarus
# Flops, latches and RAMs start at zero for the case, because in a 4-state
# netlist an unknown that the logic masks can still reach a control flop
# through reconverging gates. make gate-reset checks the start from unknown.
GATE_ZERO_START ?= 1
GATE_ICARUS_DIR := $(GATE_DIR)/icarus$(if $(filter 1,$(GATE_ZERO_START)),_zero_start)

$(GATE_DIR)/aby_gate_case: dv/gate/aby_gate_case.c dv/gate/aby_gate_dpi.c $(GATE_MODEL_SRC) dv/model/aby_case.h
	@mkdir -p $(GATE_DIR)
	$(CC) -O2 -Wall -Wextra -frounding-math -Idv/model -o $@ dv/gate/aby_gate_case.c dv/gate/aby_gate_dpi.c \
	  $(GATE_MODEL_SRC) -lm

$(GATE_ICARUS_DIR)/sim: $(GATE_DIR)/aby_sm_udp.v dv/gate/aby_gate_primitives.v dv/gate/fakeram7_256x32.v \
                        dv/gate/tb_aby_gate_icarus.v
	@mkdir -p $(GATE_ICARUS_DIR)
	@$(GATE_TIME) -o $(GATE_ICARUS_DIR)/build.time \
	iverilog -g2012 $(if $(filter 1,$(GATE_ZERO_START)),-DABY_GATE_ZERO_START) -o $@.tmp -s tb_aby_gate_icarus \
	  dv/gate/aby_gate_primitives.v \
	  $(GATE_DIR)/aby_sm_udp_cells.v $(GATE_DIR)/aby_sm_udp.v dv/gate/fakeram7_256x32.v \
	  dv/gate/tb_aby_gate_icarus.v > $(GATE_ICARUS_DIR)/build.log 2>&1 || \
	  { grep -iE "error" $(GATE_ICARUS_DIR)/build.log | head -n 20; echo "FAIL gate-saxpy: does not build"; exit 1; }
	@set -- $$(tail -n 1 $(GATE_ICARUS_DIR)/build.time); t=$$1; m=$$2; \
	  echo "gate-saxpy: simulator built in $$t s, $$((m / 1024)) MB peak"
	@mv $@.tmp $@

gate-saxpy-icarus: gate-check-inputs $(GATE_ICARUS_DIR)/sim $(GATE_DIR)/aby_gate_case
	$(MAKE) --no-print-directory -f dv/top.mk BUILD=small BUILD_DIR=$(BUILD_DIR) $(GATE_TOP_DIR)/cases/$(GATE_CASE).elf
	@rm -rf $(GATE_RUN_DIR)
	@mkdir -p $(GATE_RUN_DIR)
	@cp $(GATE_TOP_DIR)/cases/$(GATE_CASE).elf $(GATE_TOP_DIR)/cases/$(GATE_CASE).cfg $(GATE_RUN_DIR)/
	@cd $(GATE_RUN_DIR) && $(abspath $(GATE_DIR)/aby_gate_case) prepare $(GATE_CASE).cfg $(GATE_CASE).elf . || \
	  { echo "FAIL gate-saxpy: case not prepared"; exit 1; }
	@cd $(GATE_RUN_DIR) && $(GATE_TIME) -o run.time vvp -n $(abspath $(GATE_ICARUS_DIR)/sim) \
	  +memory=memory.hex +launch=launch.hex +final=final.hex +progress=$(GATE_PROGRESS) \
	  $(if $(GATE_MAX_CYCLES),+max_cycles=$(GATE_MAX_CYCLES)) > sim.log 2>&1; status=$$?; \
	  set -- $$(tail -n 1 run.time); t=$$1; m=$$2; echo "gate-saxpy: $(GATE_CASE) ran in $$t s, $$((m / 1024)) MB peak"; \
	  [ $$status -eq 0 ] && grep "^DONE" sim.log && ! grep -q "^FAIL" sim.log || \
	  { tail -n 20 sim.log; echo "FAIL gate-saxpy"; exit 1; }
	@cd $(GATE_RUN_DIR) && $(abspath $(GATE_DIR)/aby_gate_case) check $(GATE_CASE).cfg $(GATE_CASE).elf final.hex \
	  > check.log 2>&1; status=$$?; \
	  [ $$status -eq 0 ] && grep "^PASS" check.log || { tail -n 20 check.log; echo "FAIL gate-saxpy"; exit 1; }

gate-saxpy-verilator: gate-check-inputs $(GATE_DIR)/aby_sm_expanded.v
	$(MAKE) --no-print-directory -f dv/top.mk BUILD=small BUILD_DIR=$(BUILD_DIR) \
	  $(GATE_TOP_DIR)/libabymodel.a $(GATE_TOP_DIR)/cases/$(GATE_CASE).elf
	@mkdir -p $(GATE_DIR)/$(GATE_CASE)
	$(CC) -O2 -Wall -Wextra -Idv/model -c dv/gate/aby_gate_dpi.c -o $(GATE_DIR)/$(GATE_CASE)/aby_gate_dpi.o
	@$(GATE_TIME) -o $(GATE_DIR)/$(GATE_CASE)/build.time \
	$(VERILATOR) $(GATE_VERILATOR_FLAGS) -Iinclude -Idv/tb \
	  rtl/cfg/small/aby_cfg_pkg.sv rtl/common/aby_pkg.sv $(GATE_DIR)/aby_sm_expanded.v dv/gate/fakeram7_256x32.v \
	  dv/tb/aby_tb_pkg.sv dv/tb/aby_tb_l2.sv dv/tb/aby_tb_host.sv dv/gate/tb_aby_gate.sv \
	  $(abspath $(GATE_DIR)/$(GATE_CASE)/aby_gate_dpi.o $(GATE_TOP_DIR)/libabymodel.a) -LDFLAGS -lm \
	  --top-module tb_aby_gate -Mdir $(GATE_DIR)/$(GATE_CASE)/obj > $(GATE_DIR)/$(GATE_CASE)/build.log 2>&1 || \
	  { grep -E "%Error" $(GATE_DIR)/$(GATE_CASE)/build.log | head -n 20; echo "FAIL gate-saxpy: does not build"; exit 1; }
	@set -- $$(tail -n 1 $(GATE_DIR)/$(GATE_CASE)/build.time); t=$$1; m=$$2; \
	  echo "gate-saxpy: simulator built in $$t s, $$((m / 1024)) MB peak in its largest process"
	@cp $(GATE_TOP_DIR)/cases/$(GATE_CASE).elf $(GATE_TOP_DIR)/cases/$(GATE_CASE).cfg $(GATE_DIR)/$(GATE_CASE)/
	@cd $(GATE_DIR)/$(GATE_CASE) && $(GATE_TIME) -o run.time \
	  ./obj/Vtb_aby_gate +case=$(GATE_CASE).cfg +elf=$(GATE_CASE).elf +verilator+rand+reset+2 \
	  > sim.log 2>&1; status=$$?; \
	  set -- $$(tail -n 1 run.time); t=$$1; m=$$2; echo "gate-saxpy: $(GATE_CASE) ran in $$t s, $$((m / 1024)) MB peak"; \
	  [ $$status -eq 0 ] && grep "^PASS" sim.log || { tail -n 20 sim.log; echo "FAIL gate-saxpy"; exit 1; }

gate-reset: gate-check-inputs $(GATE_DIR)/aby_sm_udp.v
	@mkdir -p $(GATE_DIR)/reset
	@$(GATE_TIME) -o $(GATE_DIR)/reset/build.time \
	iverilog -g2012 -o $(GATE_DIR)/reset/sim -s tb_aby_gate_reset dv/gate/aby_gate_primitives.v \
	  $(GATE_DIR)/aby_sm_udp_cells.v $(GATE_DIR)/aby_sm_udp.v dv/gate/fakeram7_256x32.v \
	  dv/gate/tb_aby_gate_reset.v > $(GATE_DIR)/reset/build.log 2>&1 || \
	  { grep -iE "error" $(GATE_DIR)/reset/build.log | head -n 20; echo "FAIL gate-reset: does not build"; exit 1; }
	@set -- $$(tail -n 1 $(GATE_DIR)/reset/build.time); t=$$1; m=$$2; \
	  echo "gate-reset: simulator built in $$t s, $$((m / 1024)) MB peak"
	@cd $(GATE_DIR)/reset && $(GATE_TIME) -o run.time vvp -n sim > sim.log 2>&1; status=$$?; \
	  set -- $$(tail -n 1 run.time); t=$$1; m=$$2; echo "gate-reset: ran in $$t s, $$((m / 1024)) MB peak"; \
	  [ $$status -eq 0 ] && grep "^PASS" sim.log || { tail -n 20 sim.log; echo "FAIL gate-reset"; exit 1; }

# Time and peak memory of every gate-level build step on any synthesized top,
# without a testbench (make gate-cost GATE_NETLIST=<netlist> GATE_COST_TOP=aby_ctrl).
# GATE_COMPARE=1 also builds one model and checks that it gives the same outputs
# as the block build over random inputs.
GATE_COST_TOP ?= aby_sm

gate-cost: gate-check-inputs
	@TMPDIR=/tmp python3 dv/gate/aby_gate_cost.py --liberty-dir $(GATE_LIBERTY) --netlist $(GATE_NETLIST) \
	  --top $(GATE_COST_TOP) --block-cells $(GATE_BLOCK_CELLS) --verilator-flags '$(GATE_VERILATOR_FLAGS)' \
	  $(if $(filter 1,$(GATE_COMPARE)),--compare) $(GATE_DIR)/cost_$(GATE_COST_TOP)

# Model checking of the L1's same-line ordering and MSHR rules (outside CI)
MODELS := $(wildcard dv/model_check/*.m)

model:
	@test -n "$(MODELS)" || { echo "FAIL model: no Murphi models"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model
	@set -e; for m in $(MODELS); do n=$$(basename $$m .m); \
	  rumur --deadlock-detection stuck --output $(BUILD_DIR)/model/$$n.c $$m; \
	  cc -O2 -mcx16 -o $(BUILD_DIR)/model/$$n $(BUILD_DIR)/model/$$n.c -lpthread; \
	  timeout 300 $(BUILD_DIR)/model/$$n; \
	done

# Formal proofs at 4 warps and 2 lanes (rtl/cfg/formal). A bounded task states
# its depth in its .sby file, and an undecided task fails.
FORMAL_TASKS ?= sched:pool sched:issue sched:progress mrfpath:facts mrfpath:prove rfcpath:facts rfcpath:bmc \
                rfcpath:reach_walk rfcpath:reach_hit rfcpath:reach_deep rfcpath:reach_partial \
                rfcpath:reach_evict rfcpath:reach_merge rfcpath:reach_load rfcpath:reach_held \
                rfcpath:reach_dead rfcpath:reach_bypass \
                regpath:bmc regpath:reach_full regpath:reach_walk
FORMAL_TIMEOUT ?= 900

formal:
	dv/formal/run_formal.sh $(BUILD_DIR)/formal "$(FORMAL_TASKS)" $(FORMAL_TIMEOUT)

# Line, branch and cover-point coverage from the data files of the last make test
coverage:
	@ls $(COV_DIR)/data/*.dat > /dev/null 2>&1 || { echo "FAIL coverage: no data, run make test"; exit 1; }
	verilator_coverage --write $(COV_DIR)/merged.dat $(COV_DIR)/data/*.dat
	python3 dv/coverage/aby_coverage.py $(COV_DIR)/merged.dat dv/coverage/exclusions.txt \
	  dv/coverage/cover_points.txt

clean:
	rm -rf $(BUILD_DIR)
