# Top-level tests: the reference model on its own, then aby_sm against it
BUILDS      ?= large small
SEED        ?= 1
BUILD_DIR   ?= build
VERILATOR   ?= verilator
CC          ?= gcc
RV_CC       ?= riscv64-unknown-elf-gcc
PYTHON      ?= python3
JOBS        ?= $(shell nproc)
RANDOM_PROGRAMS ?= 4

CASE_DIR    := dv/tests/cases
CASES       := $(basename $(notdir $(wildcard $(CASE_DIR)/*.cfg)))
RANDOMS     := $(addprefix random_,$(shell seq 1 $(RANDOM_PROGRAMS)))
MODEL_TESTS ?= fp decode $(CASES) $(RANDOMS)
TOP_TESTS   ?= $(CASES) $(RANDOMS)

MODEL_SRC   := dv/model/aby_model.c dv/model/aby_fp.c dv/model/aby_mem.c dv/model/aby_case.c \
               dv/model/aby_golden.c
DPI_SRC     := dv/model/aby_dpi.c
TB_SRC      := dv/tb/aby_tb_pkg.sv dv/tb/aby_tb_l2.sv dv/tb/aby_tb_host.sv dv/tb/aby_tb_monitor.sv \
               dv/tb/tb_aby_sm.sv
MODEL_CFLAGS := -O2 -frounding-math -Wall -Wextra -Idv/model
RV_FLAGS    := -march=rv32imaf_zicsr -mabi=ilp32f -nostdlib -I$(CASE_DIR) -T $(CASE_DIR)/kernel.ld
VLT_INCLUDE := $(shell $(VERILATOR) --getenv VERILATOR_ROOT)/include/vltstd
# The whole SM is tens of megabytes of C++, so it is compiled at a low optimization level
SIM_CXX_OPT ?= -O1
SIM_FLAGS   := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
               -j $(JOBS) -O2 -Iinclude \
               -MAKEFLAGS "OPT_FAST=$(SIM_CXX_OPT) OPT_SLOW=-O0"

.PHONY: all
all:
	@fail=0; total=0; \
	for b in $(BUILDS); do \
	  d=$(BUILD_DIR)/$$b/top; mkdir -p $$d/cases $$d/logs; \
	  $(MAKE) --no-print-directory -f dv/top.mk prepare BUILD=$$b || exit 1; \
	  for t in $(MODEL_TESTS); do \
	    total=$$((total+1)); \
	    if [ $$t = fp ]; then \
	      $$d/aby_fp_test $$d/fp_vectors.txt > $$d/logs/model_fp.log 2>&1; \
	    elif [ $$t = decode ]; then \
	      $$d/aby_decode_test > $$d/logs/model_decode.log 2>&1; \
	    else \
	      $$d/aby_run $$d/cases/$$t.cfg $$d/cases/$$t.elf > $$d/logs/model_$$t.log 2>&1; \
	    fi; \
	    if grep -q "^PASS" $$d/logs/model_$$t.log; then echo "PASS model $$t ($$b)"; \
	    else tail -n 5 $$d/logs/model_$$t.log; echo "FAIL model $$t ($$b)"; fail=$$((fail+1)); fi; \
	  done; \
	  if [ -n "$(strip $(TOP_TESTS))" ]; then \
	    if ! $(MAKE) --no-print-directory -f dv/top.mk sim BUILD=$$b > $$d/logs/sim_build.log 2>&1; then \
	      grep -E "%Error" $$d/logs/sim_build.log | head -n 10; \
	      for t in $(TOP_TESTS); do echo "FAIL top $$t ($$b): testbench does not build"; done; \
	      fail=$$((fail+$(words $(TOP_TESTS)))); total=$$((total+$(words $(TOP_TESTS)))); continue; \
	    fi; \
	    for t in $(TOP_TESTS); do \
	      only=$$(sed -n 's/^builds[[:space:]]*//p' $$d/cases/$$t.cfg); \
	      if [ -n "$$only" ] && ! echo "$$only" | grep -qw $$b; then continue; fi; \
	      total=$$((total+1)); \
	      opts=$$(sed -n 's/^sim[[:space:]]*//p' $$d/cases/$$t.cfg | tr '\n' ' '); \
	      ( cd $$d && timeout 600 ./obj/Vtb_aby_sm +case=cases/$$t.cfg +elf=cases/$$t.elf \
	          +name=$$t +seed=$(SEED) $$opts ) > $$d/logs/top_$$t.log 2>&1; \
	      if grep -q "^PASS" $$d/logs/top_$$t.log; then echo "PASS top $$t ($$b)"; \
	      else grep -E "ERROR|FAIL|Error|fatal" $$d/logs/top_$$t.log | head -n 6; \
	        echo "FAIL top $$t ($$b)"; fail=$$((fail+1)); fi; \
	    done; \
	  fi; \
	done; \
	echo "top-level tests: $$((total-fail)) of $$total passed"; \
	[ $$fail -eq 0 ]

# Model, vectors, kernels and random programs of one build
.PHONY: prepare sim
D := $(BUILD_DIR)/$(BUILD)/top

prepare: $(D)/aby_run $(D)/aby_fp_test $(D)/aby_decode_test $(D)/fp_vectors.txt \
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

$(D)/fp_vectors.txt: dv/model/fp_vectors.py
	$(PYTHON) dv/model/fp_vectors.py 400 > $@

# A case file may name its program, otherwise the program has the case's name
$(D)/cases/%.elf: $(CASE_DIR)/%.cfg $(wildcard $(CASE_DIR)/*.S) $(CASE_DIR)/simt.inc $(CASE_DIR)/kernel.ld
	@mkdir -p $(D)/cases
	cp $< $(D)/cases/$*.cfg
	prog=$$(sed -n 's/^program[[:space:]]*//p' $<); prog=$${prog:-$*}; \
	$(RV_CC) $(RV_FLAGS) -o $@ $(CASE_DIR)/$$prog.S

$(D)/cases/random_%.elf: dv/gen/aby_randgen.py $(CASE_DIR)/simt.inc $(CASE_DIR)/kernel.ld
	@mkdir -p $(D)/cases
	$(PYTHON) dv/gen/aby_randgen.py --seed $$(( $* + 1000 * $(SEED) )) --name random_$* \
	  --out $(D)/cases
	$(RV_CC) $(RV_FLAGS) -o $@ $(D)/cases/random_$*.S

sim: $(D)/libabymodel.a
	$(VERILATOR) $(SIM_FLAGS) -f rtl/aby_$(BUILD).f -f rtl/aby_checkers.f $(TB_SRC) $(abspath $(D)/libabymodel.a) \
	  -LDFLAGS -lm --top-module tb_aby_sm -Mdir $(D)/obj
