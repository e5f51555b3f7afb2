# Aboyne-SM build, lint, elaboration and tests
BUILDS      ?= large small
BUILD_DIR   ?= build
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
JOBS        ?= $(shell nproc)
SEED        ?= 1

UNIT_TESTS  := $(notdir $(patsubst %/,%,$(dir $(wildcard dv/unit/*/tb.f))))

VERILATOR_SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                       --x-assign unique --x-initial unique -j $(JOBS) -O2 \
                       -CFLAGS "-O2" -Iinclude

.PHONY: all lint elab test test-unit test-top unit model clean

all: lint elab test

# Lint: Verilator -Wall and slang on each build
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	$(VERILATOR) --lint-only -Wall rtl/lint_waivers.vlt -f rtl/aby_$*.f -f rtl/aby_checkers.f --top-module aby_sm
	$(SLANG) -q -f rtl/aby_$*.f -f rtl/aby_checkers.f --top aby_sm

# Elaboration: Yosys reads each build and rejects latches, loops and bad nets
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p $(BUILD_DIR)/$*
	TMPDIR=/tmp BUILD=$* $(YOSYS) -q -l $(BUILD_DIR)/$*/elab.log -c syn/elab.tcl

# Tests: unit testbenches on both builds, then the top level
test: test-unit test-top

test-unit:
	@set -e; for b in $(BUILDS); do for t in $(UNIT_TESTS); do \
	  if [ -f dv/unit/$$t/builds ] && ! grep -qw $$b dv/unit/$$t/builds; then continue; fi; \
	  $(MAKE) --no-print-directory unit BUILD=$$b TEST=$$t; \
	done; done

unit:
	@mkdir -p $(BUILD_DIR)/$(BUILD)/unit_$(TEST)
	@if [ -x dv/unit/$(TEST)/prepare ]; then dv/unit/$(TEST)/prepare $(BUILD_DIR)/$(BUILD)/unit_$(TEST) $(BUILD); fi
	$(VERILATOR) $(VERILATOR_SIM_FLAGS) rtl/cfg/$(BUILD)/aby_cfg_pkg.sv -f dv/unit/$(TEST)/tb.f \
	  --top-module tb_$(TEST) -Mdir $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/obj >/dev/null
	cd $(BUILD_DIR)/$(BUILD)/unit_$(TEST) && ./obj/Vtb_$(TEST) +seed=$(SEED) > sim.log 2>&1 || \
	  { tail -n 40 sim.log; echo "FAIL unit $(TEST) ($(BUILD))"; exit 1; }
	@grep -q "^PASS" $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/sim.log || \
	  { tail -n 40 $(BUILD_DIR)/$(BUILD)/unit_$(TEST)/sim.log; echo "FAIL unit $(TEST) ($(BUILD)): no PASS line"; exit 1; }
	@echo "PASS unit $(TEST) ($(BUILD))"

test-top:
	@if [ -f dv/top.mk ]; then $(MAKE) --no-print-directory -f dv/top.mk BUILDS="$(BUILDS)" SEED=$(SEED); \
	else echo "FAIL top-level tests: dv/top.mk missing"; exit 1; fi

clean:
	rm -rf $(BUILD_DIR)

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
