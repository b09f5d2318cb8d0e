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

# Harness objects, built apart from the model so that a new model links against them unchanged
DV_HARNESS_DIR := $(DV_BUILD)/harness
DV_INCLUDE := $(DV_BUILD)/include
DV_HARNESS_SRC := $(wildcard $(DV_DIR)/harness/*.cpp)
DV_HARNESS_OBJS := $(patsubst $(DV_DIR)/harness/%.cpp,$(DV_HARNESS_DIR)/%.o,$(DV_HARNESS_SRC))
DV_VERILATOR_ROOT := $(shell $(VERILATOR) --getenv VERILATOR_ROOT 2> /dev/null)
DV_CXX := $(if $(OBJCACHE),$(OBJCACHE) ,)$(CXX)
DV_CXXFLAGS := -std=c++17 -O2 -MMD -MP -DVERILATOR=1 -DVL_USER_STOP -faligned-new -fcf-protection=none \
               -Wno-bool-operation -Wno-int-in-bool-context -Wno-shadow -Wno-sign-compare \
               -Wno-subobject-linkage -Wno-tautological-compare -Wno-uninitialized \
               -Wno-unused-but-set-parameter -Wno-unused-but-set-variable -Wno-unused-parameter \
               -Wno-unused-variable -I$(DV_INCLUDE) -I$(DV_DIR)/harness \
               -I$(DV_VERILATOR_ROOT)/include -I$(DV_VERILATOR_ROOT)/include/vltstd
# Only the runner reads the coverage switch, so the other objects are alike with and without counters
DV_COVERAGE_DEFINE := -DVM_COVERAGE=$(if $(COVERAGE_VFLAGS),1,0)

# Setup code is compiled at -O1 and long functions are split, because the coverage counters made
# single setup files take over 20 minutes at -O2
DV_VFLAGS := --cc --exe --assert -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique \
             --top-module rdl_top -j $(DV_BUILD_JOBS) -Mdir $(DV_OBJ) -o rdl_tb \
             --output-split-cfuncs 1000 --output-groups 0 \
             -CFLAGS "-std=c++17 -DVL_USER_STOP"
# The harness objects stand in for the user objects of the model's makefile, so they link first
DV_MODEL_MAKE := OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O2 VK_USER_OBJS="$(abspath $(DV_HARNESS_OBJS))"

# Kernel list from the trace flow when it is not already known
ifeq ($(KERNELS),)
-include $(DV_DIR)/kernels.mk
endif

.PHONY: dv-build dv-harness test-top test-kernels

dv-build: $(DV_BIN)

# Write the model's C++, and keep the harness's copy of its header unless the ports changed
$(DV_OBJ)/Vrdl_top.mk: $(DV_RTL) $(DV_SIM_F) $(DV_DIR)/tb.mk $(COVERAGE_STAMP)
	@mkdir -p $(DV_BUILD) $(DV_INCLUDE)
	@echo "[dv] writing the model in $(DV_OBJ)"
	@$(VERILATOR) $(DV_VFLAGS) $(COVERAGE_VFLAGS) -f $(DV_SIM_F) > $(DV_BUILD)/build.log 2>&1 \
	  || { tail -40 $(DV_BUILD)/build.log; \
	  echo "TEST top.build FAIL harness or design did not build, see $(DV_BUILD)/build.log"; exit 1; }
	@cmp -s $(DV_OBJ)/Vrdl_top.h $(DV_INCLUDE)/Vrdl_top.h || cp $(DV_OBJ)/Vrdl_top.h $(DV_INCLUDE)/Vrdl_top.h

# Compile one harness file once the model header is there
$(DV_HARNESS_DIR)/%.o: $(DV_DIR)/harness/%.cpp $(DV_DIR)/tb.mk | $(DV_OBJ)/Vrdl_top.mk
	@mkdir -p $(@D)
	@$(DV_CXX) $(DV_CXXFLAGS) -c -o $@ $< >> $(DV_BUILD)/harness.log 2>&1 \
	  || { tail -40 $(DV_BUILD)/harness.log; \
	  echo "TEST top.build FAIL harness file $< did not compile, see $(DV_BUILD)/harness.log"; exit 1; }

$(DV_HARNESS_DIR)/main.o: $(COVERAGE_STAMP)
$(DV_HARNESS_DIR)/main.o: DV_CXXFLAGS += $(DV_COVERAGE_DEFINE)

-include $(wildcard $(DV_HARNESS_OBJS:.o=.d))

dv-harness: $(DV_HARNESS_OBJS)

# Compile the harness and the model, each on DV_BUILD_JOBS jobs, and link them
$(DV_BIN): $(DV_OBJ)/Vrdl_top.mk $(DV_HARNESS)
	@echo "[dv] building the harness in $(DV_OBJ)"
	@rm -f $(DV_BUILD)/harness.log
	@$(MAKE) --no-print-directory -f $(DV_DIR)/tb.mk -j $(DV_BUILD_JOBS) dv-harness BUILD=$(BUILD) \
	  COVERAGE_STAMP=$(COVERAGE_STAMP) COVERAGE_VFLAGS="$(COVERAGE_VFLAGS)"
	@$(MAKE) --no-print-directory -C $(DV_OBJ) -f Vrdl_top.mk -j $(DV_BUILD_JOBS) $(DV_MODEL_MAKE) \
	  >> $(DV_BUILD)/build.log 2>&1 || { tail -40 $(DV_BUILD)/build.log; \
	  echo "TEST top.build FAIL harness or design did not build, see $(DV_BUILD)/build.log"; exit 1; }
	@echo "[dv] harness built"

# Each list line: name, test, seed, then plusargs for the simulator
# Each log ends with the test's wall time in seconds, which the summary ranks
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
	    begin=$$(date +%s); \
	    timeout $(DV_TEST_TIMEOUT) $(COVERAGE_RUN) $(DV_BIN) $$test --seed $$seed --as $$name "$$@" > $$log 2>&1; \
	    status=$$?; \
	    if ! grep -q "^TEST top\.$$name " $$log; then \
	      if [ $$status -eq 124 ]; then reason="time-out after $(DV_TEST_TIMEOUT) s"; \
	      else reason="no result line, exit status $$status"; fi; \
	      echo "TEST top.$$name FAIL $$reason" >> $$log; fi; \
	    echo "WALL top.$$name $$(( $$(date +%s) - begin )) s" >> $$log; \
	    grep -E "^(TEST|MEASURE|WALL) " $$log'
	@$(DV_DIR)/tests/tally.sh $(DV_BUILD)/logs $(DV_BUILD)/tests.txt

test-kernels: $(DV_BIN) $(foreach k,$(KERNELS),$(BUILD)/kernels/$(k).checked)
	@mkdir -p $(DV_BUILD)/logs
	@if [ -z "$(KERNELS)" ]; then echo "TEST top.kernels FAIL no kernel list"; exit 1; fi
	@status=0; for k in $(KERNELS); do \
	  log=$(DV_BUILD)/logs/kernel_$$k.log; \
	  echo "[dv] kernel $$k"; \
	  begin=$$(date +%s); \
	  timeout $(DV_KERNEL_TIMEOUT) $(COVERAGE_RUN) $(DV_BIN) kernel --trace $(BUILD)/kernels/$$k.trace --name $$k > $$log 2>&1; \
	  rc=$$?; \
	  if ! grep -q "^TEST top\.kernel_$$k " $$log; then \
	    echo "TEST top.kernel_$$k FAIL no result line, exit status $$rc" >> $$log; fi; \
	  echo "WALL top.kernel_$$k $$(( $$(date +%s) - begin )) s" >> $$log; \
	  grep -E "^(TEST|KERNEL|MEASURE|WALL) " $$log; \
	  grep -q "^TEST top\.kernel_$$k PASS" $$log || status=1; \
	done; \
	$(PYTHON) $(DV_DIR)/scripts/kernel_figures.py $(DV_BUILD)/logs $(KERNELS) || status=1; \
	exit $$status
