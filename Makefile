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
FORMAL_MK := $(wildcard dv/formal/*/formal.mk)
FORMAL_TARGETS := $(patsubst dv/formal/%/formal.mk,formal-%,$(FORMAL_MK))
MUTANT_JOBS ?= 4
TEST_JOBS ?= 4
TEST_TARGETS := $(UNIT_TARGETS) $(FORMAL_TARGETS) test-top test-kernels test-mutants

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

# Run every test target, TEST_JOBS at a time, and count the results
# The shared harness is built first, so parallel targets never build it twice.
test:
	@mkdir -p $(BUILD)/logs
	@rm -f $(BUILD)/logs/test-*.log
	@rm -rf $(COVERAGE_DATA)
	@echo "test: building the top-level harness"
	@$(MAKE) --no-print-directory dv-build BUILD=$(BUILD) > $(BUILD)/logs/dv-build.log 2>&1 || true
	@echo "test: running $(words $(TEST_TARGETS)) targets, $(TEST_JOBS) at a time"
	@printf '%s\n' $(TEST_TARGETS) | xargs -P $(TEST_JOBS) -I{} sh -c '\
	  log=$(BUILD)/logs/{}.log; \
	  echo "test: {} started"; \
	  if ! $(MAKE) --no-print-directory {} BUILD=$(BUILD) > $$log 2>&1; then \
	    grep -q "^TEST .* FAIL" $$log || echo "TEST make.{} FAIL target stopped before reporting, see $$log" >> $$log; \
	  fi; \
	  echo "test: {} finished"'
	@echo "test: coverage of the runs above"
	@$(MAKE) --no-print-directory coverage-report BUILD=$(BUILD) > $(BUILD)/logs/coverage-report.log 2>&1 || true
	@grep -E '^(rtl/[a-z_]+/ |total |coverage: )' $(BUILD)/logs/coverage-report.log || true
	@for target in $(TEST_TARGETS) coverage-report; do \
	  grep -E '^(TEST|MEASURE|KERNEL) ' $(BUILD)/logs/$$target.log || true; \
	done
	@$(PYTHON) dv/scripts/summarize.py $(KNOWN_FAILURES) $(addprefix $(BUILD)/logs/,$(addsuffix .log,$(TEST_TARGETS) coverage-report))

# Run every drawn mutant against the test that must catch it
test-mutants:
	@if [ ! -f dv/mutants/mutants.tsv ]; then echo "TEST mutant.table FAIL no mutant table"; exit 1; fi
	@$(PYTHON) dv/mutants/run.py --build $(BUILD) --jobs $(MUTANT_JOBS)

clean:
	rm -rf $(BUILD)
