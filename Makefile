# Ronda-LSU build and test

BUILD ?= build
RTL_F := rtl/rdl_top.f
SIM_F := dv/rdl_top_sim.f
MACRO_MODELS := $(sort $(wildcard rtl/models/*.sv))
TOP := rdl_top
VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3
KNOWN_FAILURES := dv/tests

UNIT_MK := $(wildcard dv/unit/*/unit.mk)
UNIT_TARGETS := $(patsubst dv/unit/%/unit.mk,test-unit-%,$(UNIT_MK))
# Result names of the unit runs to run, such as lq.random.seed1, or empty for every run
UNIT_TESTS ?=
export UNIT_TESTS
FORMAL_MK := $(wildcard dv/formal/*/formal.mk)
FORMAL_TARGETS := $(patsubst dv/formal/%/formal.mk,formal-%,$(FORMAL_MK))
# Jobs at once, each of which builds or simulates on two threads
CORES := $(shell nproc 2> /dev/null || echo 2)
HALF_CORES := $(shell expr $(CORES) / 2 \| 1)
MUTANT_JOBS ?= $(HALF_CORES)
TEST_JOBS ?= $(HALF_CORES)
# Top-level simulations run on every core. They share the cores with the other targets while those
# run, and have them to themselves at the end, where test-top finishes last.
DV_JOBS ?= $(CORES)

TEST_TARGETS := test-mutants test-top $(UNIT_TARGETS) $(FORMAL_TARGETS) test-kernels

# Cache the simulator's C++ objects in the build folder. The mutant copies share the cache of the
# run that made them, and the base folder makes the paths of one copy match those of another.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE := ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR := $(CURDIR)
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

.PHONY: all lint test elab synth model kernels clean help test-mutants

all: lint test

help:
	@echo "make lint    Verilator -Wall and slang on the shipped file lists"
	@echo "make test    unit and top-level tests, kernels and target measurements"
	@echo "make elab    synthesis read of the whole design (latches, loops, drivers)"
	@echo "make synth   full-size synthesis at the ASAP7 slow corner"
	@echo "make model   protocol models (outside CI)"
	@echo "make equiv   equivalence of the synthesis netlist and the RTL"
	@echo "make pnr     placement and routing at the ASAP7 corners"
	@echo "make gates-sim    one top-level test on the synthesis netlist"
	@echo "make gates-reset  the synthesis netlist through reset from an unknown state"
	@echo "tool commands are kept in tools/"

include tools/tools.mk
-include dv/coverage/coverage.mk
-include dv/kernels.mk
-include dv/tb.mk
include $(UNIT_MK)
include $(FORMAL_MK)
-include dv/model/model.mk
-include dv/soak.mk
-include $(sort $(wildcard dv/mk/*.mk))

# Lint each shipped build
lint:
	@mkdir -p $(BUILD)/logs
	@echo "lint: verilator on $(RTL_F)"
	@if $(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/rdl_top.vlt -f $(RTL_F) $(MACRO_MODELS) > $(BUILD)/logs/lint-verilator.txt 2>&1; \
	  then echo "TEST lint.verilator PASS"; \
	  else cat $(BUILD)/logs/lint-verilator.txt; echo "TEST lint.verilator FAIL warnings or errors"; exit 1; fi
	@echo "lint: verilator on $(SIM_F) with checkers"
	@if $(VERILATOR) --lint-only -Wall --assert --top-module $(TOP) rtl/lint/rdl_top.vlt -f $(SIM_F) > $(BUILD)/logs/lint-verilator-sim.txt 2>&1; \
	  then echo "TEST lint.verilator_sim PASS"; \
	  else cat $(BUILD)/logs/lint-verilator-sim.txt; echo "TEST lint.verilator_sim FAIL warnings or errors"; exit 1; fi
	@echo "lint: slang on $(RTL_F)"
	@if $(SLANG) --top $(TOP) -f $(RTL_F) $(MACRO_MODELS) > $(BUILD)/logs/lint-slang.txt 2>&1 && ! grep -q "warning:" $(BUILD)/logs/lint-slang.txt; \
	  then echo "TEST lint.slang PASS"; \
	  else cat $(BUILD)/logs/lint-slang.txt; echo "TEST lint.slang FAIL warnings or errors"; exit 1; fi

# Run every test target and count the results
# The mutants start at once with jobs of their own. The other targets share TEST_JOBS slots in the
# order of TEST_ORDER, the longest first. test-top builds the harness in its own slot, and the other
# targets that run the harness start once it has finished, so that the harness is never built twice.
# The kernel traces are built first, because two kernel targets read them and would build them at once.
# Nothing may hold test-top back, because make queues a target that waits behind every target that
# could start meanwhile.
TEST_REST = $(filter-out test-mutants,$(TEST_TARGETS))
TEST_HARNESS = $(filter test-top test-kernel%,$(TEST_REST))
TEST_LONG := test-top formal-sq test-unit-lq formal-lq test-unit-dc formal-sb formal-mshr formal-rchk formal-mutant_m062 test-unit-tlb
TEST_ORDER = kernels $(filter $(TEST_REST),$(TEST_LONG)) $(filter-out $(TEST_LONG),$(TEST_REST))
TEST_RUNS = $(addprefix run-,$(TEST_ORDER))
define run_test_target
log=$(BUILD)/logs/$$0.log; \
begin=$$(date +%s); \
echo "test: $$0 started"; \
if ! $(MAKE) --no-print-directory $$0 BUILD=$(BUILD) > $$log 2>&1; then \
  grep -q "^TEST .* FAIL" $$log || echo "TEST make.$$0 FAIL target stopped before reporting, see $$log" >> $$log; \
fi; \
echo "test: $$0 finished after $$(( $$(date +%s) - begin )) s"
endef

test:
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/test-*.log
	@rm -rf $(COVERAGE_DATA)
	@$(MAKE) --no-print-directory $(COVERAGE_STAMP) BUILD=$(BUILD)
	@echo "test: $(words $(TEST_TARGETS)) targets on $(CORES) cores, the mutants with $(MUTANT_JOBS) jobs and the rest $(TEST_JOBS) at a time"
	@start=$$(date +%s); \
	sh -c '$(run_test_target)' test-mutants & \
	mutants=$$!; \
	$(MAKE) --no-print-directory -j $(TEST_JOBS) $(TEST_RUNS) BUILD=$(BUILD); \
	wait $$mutants; \
	echo "test: all targets finished in $$(( $$(date +%s) - start )) s"
	@echo "test: coverage of the runs above"
	@$(MAKE) --no-print-directory coverage-report BUILD=$(BUILD) > $(BUILD)/logs/coverage-report.log 2>&1 || true
	@grep -E '^(rtl/[a-z_]+/ |total |coverage: |COVER )' $(BUILD)/logs/coverage-report.log || true
	@for target in $(TEST_TARGETS) coverage-report; do \
	  grep -E '^(TEST|MEASURE|KERNEL) ' $(BUILD)/logs/$$target.log || true; \
	done
	@$(PYTHON) dv/scripts/summarize.py $(KNOWN_FAILURES) $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(TEST_TARGETS) coverage-report))

# Run one target of make test into its log
.PHONY: $(TEST_RUNS)
$(TEST_RUNS): run-%:
	@sh -c '$(run_test_target)' $*

$(addprefix run-,$(filter-out test-top,$(TEST_HARNESS))): run-test-top run-kernels

# Run every drawn mutant against the test that must catch it
test-mutants:
	@if [ ! -f dv/mutants/mutants.tsv ]; then echo "TEST mutant.table FAIL no mutant table"; exit 1; fi
	@$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
