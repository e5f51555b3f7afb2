# Top-level tests: the reference model on its own, then aby_sm against it
BUILDS      ?= large small
SEED        ?= 1
# Seed of the random initial state, by default a checksum of SEED, the build and the test
RAND_SEED   ?=
BUILD_DIR   ?= build
VERILATOR   ?= verilator
CC          ?= gcc
RV_CC       ?= riscv64-unknown-elf-gcc
PYTHON      ?= python3
JOBS        ?= $(shell nproc)
RANDOM_PROGRAMS ?= 8
# A range of random programs outside CI: make -f dv/top.mk random SEEDS=100-199
SEEDS       ?=
# Generator options, for example RANDGEN_FLAGS="--weight fault=0 --weight loop=20"
RANDGEN_FLAGS ?=
QEMU        ?= qemu-riscv32

CASE_DIR    := dv/tests/cases
CASES       := $(basename $(notdir $(wildcard $(CASE_DIR)/*.cfg)))
ifeq ($(SEEDS),)
RANDOMS     := $(addprefix random_,$(shell seq 1 $(RANDOM_PROGRAMS)))
else
RANDOMS     := $(addprefix random_,$(shell seq $(subst -, ,$(SEEDS))))
endif
# Random programs are the longest runs, so they go first and the short cases fill in behind them
MODEL_TESTS ?= fp decode rules liveness $(CASES) $(RANDOMS)
TOP_TESTS   ?= $(RANDOMS) $(CASES)

MODEL_SRC   := dv/model/aby_model.c dv/model/aby_fp.c dv/model/aby_mem.c dv/model/aby_case.c \
               dv/model/aby_golden.c
DPI_SRC     := dv/model/aby_dpi.c
TB_SRC      := dv/tb/aby_tb_pkg.sv dv/tb/aby_tb_l2.sv dv/tb/aby_tb_host.sv dv/tb/aby_tb_monitor.sv \
               dv/tb/aby_tb_sram_count.sv dv/tb/aby_tb_counts.sv dv/tb/aby_tb_probe.sv \
               dv/tb/aby_tb_mrf_probe.sv dv/tb/aby_tb_coll_probe.sv dv/tb/aby_tb_held_probe.sv \
               dv/tb/aby_tb_wb_probe.sv dv/tb/aby_tb_order_check.sv dv/tb/tb_aby_sm.sv
MODEL_CFLAGS := -O2 -frounding-math -Wall -Wextra -Idv/model
RV_FLAGS    := -march=rv32imaf_zicsr -mabi=ilp32f -nostdlib -I$(CASE_DIR) -T $(CASE_DIR)/kernel.ld
VLT_INCLUDE := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
# The whole SM is tens of megabytes of C++, so it is compiled at a low optimization level
SIM_CXX_OPT ?= -O1
SIM_FLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
               --x-assign unique --x-initial unique -j $(JOBS) -O2 -Iinclude -Idv/tb \
               -MAKEFLAGS "OPT_FAST=$(SIM_CXX_OPT) OPT_SLOW=-O0" $(SIM_EXTRA)

# Kernels of the suite whose DEAD hints the liveness pass checks
LIVENESS_KERNELS ?= saxpy stencil reduction bitonic histogram sgemm
export LIVENESS_KERNELS

KNOWN       := dv/tests/known_failures.txt
TEST_TIMEOUT ?= 1800
RUN         := dv/tests/run_case

# Both builds and all their tests go through one make, so a build's cases start as soon as its
# simulator is ready and never wait for the other build
.PHONY: all runs
all:
	@rm -rf $(foreach b,$(BUILDS),$(BUILD_DIR)/$(b)/top/results)
	@start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory -f dv/top.mk -k -j $(JOBS) runs || status=1; \
	stale=0; \
	while read -r t b rest; do \
	  case "$$t" in ''|\#*) continue ;; esac; \
	  if [ ! -f $(CASE_DIR)/$$t.cfg ] && ! echo "$$t" | grep -qE '^random_[0-9]+$$' || \
	     [ ! -f rtl/aby_$$b.f ]; then \
	    echo "FAIL $(KNOWN): '$$t $$b' names no case or build"; stale=$$((stale+1)); fi; \
	done < $(KNOWN); \
	echo "--- summary, $$(( $$(date +%s) - start )) s"; \
	cat $(foreach b,$(BUILDS),$(BUILD_DIR)/$(b)/top/results/*) 2>/dev/null | sort -k2,3 > $(BUILD_DIR)/top_summary.txt; \
	cat $(BUILD_DIR)/top_summary.txt; \
	count() { grep -c "^$$1 " $(BUILD_DIR)/top_summary.txt; }; \
	fail=$$(( $$(count FAIL) + stale )); \
	echo "top-level tests: $$(count PASS) passed, $$fail failed, $$(count XFAIL) xfail, $$(count XPASS) xpass"; \
	[ $$status -eq 0 ] || echo "FAIL: a model or simulator build failed, see the logs"; \
	[ $$fail -eq 0 ] && [ $$status -eq 0 ]

runs: $(foreach b,$(BUILDS),$(addprefix $(BUILD_DIR)/$(b)/top/results/model_,$(MODEL_TESTS)))
ifneq ($(strip $(TOP_TESTS)),)
runs: $(foreach b,$(BUILDS),$(addprefix $(BUILD_DIR)/$(b)/top/results/top_,$(TOP_TESTS)))
endif

# Random programs of a seed range, on the model alone and on both builds
.PHONY: random
random:
	@test -n "$(RANDOMS)" && test -n "$(SEEDS)" || { echo "FAIL random: give SEEDS=FIRST-LAST"; exit 1; }
	@$(MAKE) --no-print-directory -f dv/top.mk all SEEDS="$(SEEDS)" TOP_TESTS="$(RANDOMS)" MODEL_TESTS="$(RANDOMS)"

# Instruction-set cross-check: single-thread kernels on the model and on qemu-riscv32, which
# stands in for Spike because no package here serves Spike
ISA_DIR      := $(CASE_DIR)/isa
ISA_PROGRAMS := $(basename $(notdir $(wildcard $(ISA_DIR)/*.S)))
ISA_RANDOM   ?= 4
ISA_RANDOMS  := $(addprefix single_,$(shell seq 1 $(ISA_RANDOM)))
ISA_BUILD    := $(BUILD_DIR)/isa

.PHONY: isa-check
isa-check: $(ISA_BUILD)/aby_trace $(addprefix $(ISA_BUILD)/,$(addsuffix .elf,$(ISA_PROGRAMS) $(ISA_RANDOMS)))
	@command -v $(QEMU) > /dev/null || { echo "FAIL isa: $(QEMU) not found"; exit 1; }
	@status=0; for p in $(ISA_PROGRAMS) $(ISA_RANDOMS); do \
	  $(PYTHON) dv/model/aby_isa_check.py --tool $(ISA_BUILD)/aby_trace --cfg $(ISA_DIR)/single.cfg \
	    --elf $(ISA_BUILD)/$$p.elf --log $(ISA_BUILD)/$$p.qemu.log --qemu $(QEMU) || status=1; \
	done; \
	[ $$status -eq 0 ] && echo "isa-check: all programs agree with qemu" || { echo "FAIL isa-check"; exit 1; }

$(ISA_BUILD)/aby_trace: dv/model/aby_trace.c $(MODEL_SRC) dv/model/aby_model.h dv/model/aby_case.h
	@mkdir -p $(ISA_BUILD)
	$(CC) $(MODEL_CFLAGS) -o $@ dv/model/aby_trace.c $(MODEL_SRC) -lm

ISA_RV_FLAGS := -march=rv32imaf_zicsr -mabi=ilp32f -nostdlib -I$(ISA_DIR) -T $(CASE_DIR)/kernel.ld \
                -Wl,--no-warn-rwx-segments

$(ISA_BUILD)/%.elf: $(ISA_DIR)/%.S $(ISA_DIR)/single.inc
	@mkdir -p $(ISA_BUILD)
	$(RV_CC) $(ISA_RV_FLAGS) -o $@ $<

$(ISA_BUILD)/single_%.elf: dv/gen/aby_randgen.py $(ISA_DIR)/single.inc
	@mkdir -p $(ISA_BUILD)
	$(PYTHON) dv/gen/aby_randgen.py --single-thread --seed $$(( $* + 5000 + 1000 * $(SEED) )) \
	  --name single_$* --out $(ISA_BUILD)
	$(RV_CC) $(ISA_RV_FLAGS) -o $@ $(ISA_BUILD)/single_$*.S

define build_rules
.PHONY: prepare-$(1) sim-$(1)
prepare-$(1):
	@mkdir -p $(BUILD_DIR)/$(1)/top/logs
	@$$(MAKE) --no-print-directory -f dv/top.mk prepare BUILD=$(1) > $(BUILD_DIR)/$(1)/top/logs/prepare.log 2>&1 || \
	  { tail -n 20 $(BUILD_DIR)/$(1)/top/logs/prepare.log; echo "FAIL prepare ($(1))"; exit 1; }

sim-$(1): prepare-$(1)
	@start=$$$$(date +%s); \
	if $$(MAKE) --no-print-directory -f dv/top.mk sim BUILD=$(1) > $(BUILD_DIR)/$(1)/top/logs/sim_build.log 2>&1; then \
	  echo "simulator of $(1) built in $$$$(( $$$$(date +%s) - start )) s"; \
	else \
	  grep -E "%Error" $(BUILD_DIR)/$(1)/top/logs/sim_build.log | head -n 10; \
	  for t in $(TOP_TESTS); do $(RUN) broken $(1) $$$$t $(BUILD_DIR)/$(1)/top $(SEED) 0; done; \
	  exit 1; \
	fi

$(BUILD_DIR)/$(1)/top/results/model_%: prepare-$(1)
	@$(RUN) model $(1) $$* $(BUILD_DIR)/$(1)/top $(SEED) 0

$(BUILD_DIR)/$(1)/top/results/top_%: sim-$(1)
	@$(RUN) top $(1) $$* $(BUILD_DIR)/$(1)/top $(SEED) $(TEST_TIMEOUT) $(RAND_SEED)
endef
$(foreach b,$(BUILDS),$(eval $(call build_rules,$(b))))

# Model, vectors, kernels and random programs of one build
.PHONY: prepare sim
D := $(BUILD_DIR)/$(BUILD)/top

prepare: $(D)/aby_run $(D)/aby_fp_test $(D)/aby_decode_test $(D)/aby_rules_test $(D)/fp_vectors.txt \
         $(addprefix $(D)/cases/,$(addsuffix .elf,$(CASES) $(RANDOMS)))

$(D)/libabymodel.a: $(MODEL_SRC) $(DPI_SRC) dv/model/aby_model.h dv/model/aby_case.h
	@mkdir -p $(D)/lib
	for f in $(MODEL_SRC) $(DPI_SRC); do \
	  $(CC) $(MODEL_CFLAGS) -I$(VLT_INCLUDE) -fPIC -c $$f -o $(D)/lib/$$(basename $$f .c).o || exit 1; \
	done
	ar rcs $@ $(D)/lib/*.o

$(D)/aby_run: dv/model/aby_run.c $(MODEL_SRC) dv/model/aby_model.h dv/model/aby_case.h
	@mkdir -p $(D)
	$(CC) $(MODEL_CFLAGS) -o $@ dv/model/aby_run.c $(MODEL_SRC) -lm

$(D)/aby_fp_test: dv/model/aby_fp_test.c dv/model/aby_fp.c dv/model/aby_model.h
	$(CC) $(MODEL_CFLAGS) -o $@ dv/model/aby_fp_test.c dv/model/aby_fp.c -lm

$(D)/aby_decode_test: dv/model/aby_decode_test.c $(MODEL_SRC) dv/model/aby_model.h
	$(CC) $(MODEL_CFLAGS) -o $@ dv/model/aby_decode_test.c $(MODEL_SRC) -lm

$(D)/aby_rules_test: dv/model/aby_rules_test.c $(MODEL_SRC) dv/model/aby_model.h
	$(CC) $(MODEL_CFLAGS) -o $@ dv/model/aby_rules_test.c $(MODEL_SRC) -lm

$(D)/fp_vectors.txt: dv/model/fp_vectors.py
	$(PYTHON) dv/model/fp_vectors.py 400 > $@.tmp
	mv $@.tmp $@

# A case file may name its program, otherwise the program has the case's name. A case with a
# random line takes the generator's program and case file for those options instead, and adds
# its own sim, max_cycles and builds lines.
$(D)/cases/%.elf: $(CASE_DIR)/%.cfg $(wildcard $(CASE_DIR)/*.S) $(CASE_DIR)/simt.inc $(CASE_DIR)/kernel.ld \
                  dv/gen/aby_randgen.py
	@mkdir -p $(D)/cases
	random=$$(sed -n 's/^random[[:space:]]*//p' $<); \
	if [ -n "$$random" ]; then \
	  $(PYTHON) dv/gen/aby_randgen.py $$random --name $* --out $(D)/cases && \
	  grep -E '^(sim|max_cycles|builds)[[:space:]]' $< >> $(D)/cases/$*.cfg && \
	  $(RV_CC) $(RV_FLAGS) -o $@ $(D)/cases/$*.S; \
	else \
	  cp $< $(D)/cases/$*.cfg && \
	  prog=$$(sed -n 's/^program[[:space:]]*//p' $<) && prog=$${prog:-$*} && \
	  $(RV_CC) $(RV_FLAGS) -o $@ $(CASE_DIR)/$$prog.S; \
	fi

# The generator options are kept in a file, so that changing them rebuilds the programs
$(D)/cases/randgen.flags: FORCE
	@mkdir -p $(D)/cases
	@echo '$(RANDGEN_FLAGS)' | cmp -s - $@ || echo '$(RANDGEN_FLAGS)' > $@

.PHONY: FORCE
FORCE:

$(D)/cases/random_%.elf: dv/gen/aby_randgen.py $(CASE_DIR)/simt.inc $(CASE_DIR)/kernel.ld \
                         $(D)/cases/randgen.flags
	@mkdir -p $(D)/cases
	$(PYTHON) dv/gen/aby_randgen.py --seed $$(( $* + 1000 * $(SEED) )) --name random_$* \
	  --out $(D)/cases $(RANDGEN_FLAGS)
	$(RV_CC) $(RV_FLAGS) -o $@ $(D)/cases/random_$*.S

# Verilator skips its run when no Verilog source changed and does not relink for a newer model
# library, so the old binary is removed first
sim: $(D)/libabymodel.a
	@if [ $(D)/libabymodel.a -nt $(D)/obj/Vtb_aby_sm ]; then rm -f $(D)/obj/Vtb_aby_sm; fi
	$(VERILATOR) $(SIM_FLAGS) -f rtl/aby_$(BUILD).f -f rtl/aby_checkers.f $(TB_SRC) $(abspath $(D)/libabymodel.a) \
	  -LDFLAGS -lm --top-module tb_aby_sm -Mdir $(D)/obj
