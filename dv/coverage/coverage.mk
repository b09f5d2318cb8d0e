# Line and branch coverage

VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3
COVERAGE ?= 1
COVERAGE_OUT := $(BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_OUT)/data
COVERAGE_STAMP := $(COVERAGE_OUT)/vflags
COVER_POINTS := dv/coverage/cover_points.tsv
COVERAGE_TARGETS := test-top test-kernels test-kernels-xlate test-kernel-atomics \
	$(patsubst dv/unit/%/unit.mk,test-unit-%,$(wildcard dv/unit/*/unit.mk))

# Hooks read by dv/tb.mk, the unit makefiles and their run scripts
ifeq ($(COVERAGE),1)
COVERAGE_VFLAGS := --coverage-line
COVERAGE_RUN := dv/coverage/run_one.sh $(COVERAGE_DATA)
export COVERAGE_RUN
else
COVERAGE_VFLAGS :=
COVERAGE_RUN :=
unexport COVERAGE_RUN
endif

.PHONY: coverage coverage-report coverage-clean FORCE

# Rebuild every testbench when the counters are switched on or off
$(COVERAGE_STAMP): FORCE
	@mkdir -p $(@D)
	@echo '$(COVERAGE_VFLAGS)' | cmp -s - $@ || echo '$(COVERAGE_VFLAGS)' > $@

# Drop the data of earlier runs
coverage-clean:
	@rm -rf $(COVERAGE_DATA)

# Run only the measured targets, then report
coverage: coverage-clean
	@if [ "$(COVERAGE)" != 1 ]; then echo "TEST coverage.data FAIL counters are off (COVERAGE=$(COVERAGE))"; exit 1; fi
	@status=0; for target in $(COVERAGE_TARGETS); do \
	  log=$(BUILD)/logs/$$target.log; \
	  mkdir -p $(BUILD)/logs; \
	  echo "coverage: $$target, log $$log"; \
	  $(MAKE) --no-print-directory $$target BUILD=$(BUILD) > $$log 2>&1 || status=1; \
	  grep -E '^TEST .* FAIL' $$log | head -n 10; \
	done; \
	$(MAKE) --no-print-directory coverage-report BUILD=$(BUILD) || status=1; \
	exit $$status

# Merge the data of every run, apply the exclusions and count the cover points
coverage-report:
	@files=$$(find $(COVERAGE_DATA) -name '*.dat' -size +0 2>/dev/null | sort); \
	top_files=$$(find $(COVERAGE_DATA) -name 'rdl_tb.*.dat' -size +0 2>/dev/null | sort); \
	empty=$$(find $(COVERAGE_DATA) -name '*.dat' -size 0 2>/dev/null | sort); \
	status=0; \
	echo "coverage: merging $$(echo $$files | wc -w) data files from $(COVERAGE_DATA)"; \
	if [ -z "$$files" ]; then \
	  echo "TEST coverage.lines FAIL no coverage data in $(COVERAGE_DATA)"; \
	  echo "TEST coverage.branches FAIL no coverage data in $(COVERAGE_DATA)"; exit 1; fi; \
	for file in $$empty; do echo "coverage: no data from $$(basename $$file), the run was stopped"; done; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_OUT)/merged.dat $$files > $(COVERAGE_OUT)/merge.log 2>&1 \
	  || { cat $(COVERAGE_OUT)/merge.log; \
	    echo "TEST coverage.lines FAIL merge failed"; echo "TEST coverage.branches FAIL merge failed"; exit 1; }; \
	if [ -n "$$top_files" ]; then \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_OUT)/top.dat $$top_files >> $(COVERAGE_OUT)/merge.log 2>&1 \
	    && $(PYTHON) dv/coverage/report.py --data $(COVERAGE_OUT)/top.dat --exclusions dv/coverage/exclusions.txt \
	      --holes $(COVERAGE_OUT)/top_holes.txt \
	      --summary "top-level tests alone" > $(COVERAGE_OUT)/top_report.txt 2>&1; \
	  tail -n 1 $(COVERAGE_OUT)/top_report.txt; \
	fi; \
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_OUT)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --holes $(COVERAGE_OUT)/holes.txt || status=1; \
	$(PYTHON) dv/coverage/cover_points.py --table $(COVER_POINTS) --logs $(BUILD)/dv/logs \
	  --tests $(BUILD)/dv/tests.txt --doc doc/verification.rst || status=1; \
	exit $$status
