# Coverage builds and runs, scheduled by make so that the unit testbenches build and run while
# the two top-level simulators compile
COV_DIR     ?= build/coverage
BUILDS      ?= large small
JOBS        ?= $(shell nproc)
UNIT_TESTS  ?=
TOP_TESTS   ?=
# Threads of each top-level simulator build; the rest of the slots take unit builds and runs
SIM_JOBS    ?= $(shell n=$$(( $(JOBS) / 3 )); [ $$n -ge 1 ] && echo $$n || echo 1)
COV_FLAGS   := --coverage-line --coverage-user dv/coverage/aby_cover_bind.sv
export COV_DIR COV_FLAGS

SIMS      := $(addprefix sim-,$(BUILDS))
TOP_RUNS  := $(foreach b,$(BUILDS),$(addprefix top-$(b)-,$(TOP_TESTS)))
UNIT_RUNS := $(foreach b,$(BUILDS),$(addprefix unit-$(b)-,$(UNIT_TESTS)))

.PHONY: all $(SIMS) $(TOP_RUNS) $(UNIT_RUNS)

# The simulators come first in the list, so make starts them first
all: $(SIMS) $(UNIT_RUNS) $(TOP_RUNS)

define build_rules
sim-$(1):
	@if $$(MAKE) --no-print-directory -f dv/top.mk prepare BUILD=$(1) BUILD_DIR=$(COV_DIR)/top \
	      TOP_TESTS="$(TOP_TESTS)" > $(COV_DIR)/logs/prepare_$(1).log 2>&1 && \
	    $$(MAKE) --no-print-directory -f dv/top.mk sim BUILD=$(1) BUILD_DIR=$(COV_DIR)/top \
	      JOBS=$(SIM_JOBS) SIM_EXTRA="$(COV_FLAGS)" > $(COV_DIR)/logs/sim_$(1).log 2>&1; then \
	  echo "top-level simulator ($(1)) built"; \
	else \
	  echo "FAIL top-level simulator ($(1)) does not build" >> $(COV_DIR)/results.txt; \
	fi

$(addprefix top-$(1)-,$(TOP_TESTS)): top-$(1)-%: sim-$(1)
	@sh dv/coverage/run_one.sh top $(1) $$*

$(addprefix unit-$(1)-,$(UNIT_TESTS)): unit-$(1)-%:
	@sh dv/coverage/run_one.sh unit $(1) $$*
endef
$(foreach b,$(BUILDS),$(eval $(call build_rules,$(b))))
