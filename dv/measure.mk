# Measurement of targets 1 to 3 on the cases in dv/tests/cases/measure, one table at the end
BUILDS      ?= large small
BUILD_DIR   ?= build
SEED        ?= 1
RAND_SEED   ?=
JOBS        ?= $(shell nproc)
PYTHON      ?= python3
MEASURE_TIMEOUT ?= 1800
MEASURE_CASES ?=

# The top-level simulator is rebuilt only when a source is newer, so that a measurement after
# make test-top does not elaborate the SM again
.PHONY: measure
measure:
	@for b in $(BUILDS); do \
	  sim=$(BUILD_DIR)/$$b/top/obj/Vtb_aby_sm; \
	  if [ ! -x $$sim ] || [ -n "$$(find rtl dv/tb dv/model include -type f -newer $$sim | head -n 1)" ]; then \
	    $(MAKE) --no-print-directory -f dv/top.mk BUILD_DIR=$(BUILD_DIR) BUILDS="$$b" JOBS=$(JOBS) sim-$$b || exit 1; \
	  fi; \
	done
	@$(PYTHON) scripts/aby_measure.py --dir $(BUILD_DIR) --builds "$(BUILDS)" --jobs $(JOBS) \
	  --seed $(SEED) $(if $(RAND_SEED),--rand-seed $(RAND_SEED)) --timeout $(MEASURE_TIMEOUT) --cases "$(MEASURE_CASES)"
