# Top-level testbench

BUILD ?= build
VERILATOR ?= verilator
PYTHON ?= python3

DV_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
DV_BUILD := $(BUILD)/dv
DV_OBJ := $(DV_BUILD)/obj
DV_BIN := $(DV_OBJ)/rdl_tb
DV_SIM_F ?= $(DV_DIR)/rdl_top_sim.f
DV_TEST_LIST := $(sort $(wildcard $(DV_DIR)/tests/top_tests*.txt))
DV_TEST_TIMEOUT ?= 600
DV_KERNEL_TIMEOUT ?= 400
DV_JOBS ?= 2
DV_TESTS ?=
# The harness build comes before every top-level run, so it takes every core
DV_BUILD_JOBS ?= $(shell nproc 2> /dev/null || echo 2)

DV_HARNESS := $(wildcard $(DV_DIR)/harness/*.cpp) $(wildcard $(DV_DIR)/harness/*.h)
DV_RTL := $(shell find rtl -name '*.sv' -o -name '*.svh' -o -name '*.f' 2>/dev/null)

# Setup code is compiled at -O1 and long functions are split, because the coverage counters made
# single setup files take over 20 minutes at -O2
DV_VFLAGS := --cc --exe --build --assert -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique \
             --top-module rdl_top -j $(DV_BUILD_JOBS) -Mdir $(DV_OBJ) -o rdl_tb \
             --output-split-cfuncs 1000 --output-groups 0 \
             -CFLAGS "-std=c++17 -DVL_USER_STOP -I$(abspath $(DV_DIR)/harness)" \
             -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2"

# Kernel list from the trace flow when it is not already known
ifeq ($(KERNELS),)
-include $(DV_DIR)/kernels.mk
endif

.PHONY: dv-build test-top test-kernels

dv-build: $(DV_BIN)

$(DV_BIN): $(DV_HARNESS) $(DV_RTL) $(DV_SIM_F) $(DV_DIR)/tb.mk $(COVERAGE_STAMP)
	@mkdir -p $(DV_BUILD)
	@echo "[dv] building the harness in $(DV_OBJ)"
	@$(VERILATOR) $(DV_VFLAGS) $(COVERAGE_VFLAGS) -f $(DV_SIM_F) $(abspath $(filter %.cpp,$(DV_HARNESS))) \
	  > $(DV_BUILD)/build.log 2>&1 || { tail -40 $(DV_BUILD)/build.log; \
	  echo "TEST top.build FAIL harness or design did not build, see $(DV_BUILD)/build.log"; exit 1; }
	@echo "[dv] harness built"

# Each list line: name, test, seed, then plusargs for the simulator
# DV_TESTS names the lines to run, all of them when it is empty.
test-top: $(DV_BIN)
	@mkdir -p $(DV_BUILD)/logs
	@cat $(DV_TEST_LIST) | grep -v '^#' | grep -v '^ *$$' | \
	  awk -v names="$(DV_TESTS)" 'BEGIN { count = split(names, list, " "); for (i = 1; i <= count; i++) wanted[list[i]] = 1 } \
	    count == 0 || ($$1 in wanted)' > $(DV_BUILD)/tests.txt
	@status=0; for name in $(DV_TESTS); do \
	  if ! awk '{ print $$1 }' $(DV_BUILD)/tests.txt | grep -qx "$$name"; then \
	    echo "TEST top.$$name FAIL not in $(DV_TEST_LIST)"; status=1; fi; \
	done; exit $$status
	@echo "[dv] running $$(wc -l < $(DV_BUILD)/tests.txt) top-level tests, $(DV_JOBS) at a time"
	@cat $(DV_BUILD)/tests.txt | \
	  xargs -P $(DV_JOBS) -L 1 sh -c 'name=$$0; test=$$1; seed=$$2; shift 2; \
	    log=$(DV_BUILD)/logs/$$name.log; \
	    timeout $(DV_TEST_TIMEOUT) $(COVERAGE_RUN) $(DV_BIN) $$test --seed $$seed --as $$name "$$@" > $$log 2>&1; \
	    status=$$?; \
	    if ! grep -q "^TEST top\.$$name " $$log; then \
	      if [ $$status -eq 124 ]; then reason="time-out after $(DV_TEST_TIMEOUT) s"; \
	      else reason="no result line, exit status $$status"; fi; \
	      echo "TEST top.$$name FAIL $$reason" >> $$log; fi; \
	    grep -E "^(TEST|MEASURE) " $$log'
	@$(DV_DIR)/tests/tally.sh $(DV_BUILD)/logs $(DV_BUILD)/tests.txt

test-kernels: $(DV_BIN) $(foreach k,$(KERNELS),$(BUILD)/kernels/$(k).checked)
	@mkdir -p $(DV_BUILD)/logs
	@if [ -z "$(KERNELS)" ]; then echo "TEST top.kernels FAIL no kernel list"; exit 1; fi
	@status=0; for k in $(KERNELS); do \
	  log=$(DV_BUILD)/logs/kernel_$$k.log; \
	  echo "[dv] kernel $$k"; \
	  timeout $(DV_KERNEL_TIMEOUT) $(COVERAGE_RUN) $(DV_BIN) kernel --trace $(BUILD)/kernels/$$k.trace --name $$k > $$log 2>&1; \
	  rc=$$?; \
	  if ! grep -q "^TEST top\.kernel_$$k " $$log; then \
	    echo "TEST top.kernel_$$k FAIL no result line, exit status $$rc" >> $$log; fi; \
	  grep -E "^(TEST|KERNEL|MEASURE) " $$log; \
	  grep -q "^TEST top\.kernel_$$k PASS" $$log || status=1; \
	done; \
	$(PYTHON) $(DV_DIR)/scripts/kernel_figures.py $(DV_BUILD)/logs $(KERNELS) || status=1; \
	exit $$status
