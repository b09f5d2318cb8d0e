# Line and branch coverage

VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3
COVERAGE_BUILD ?= build/cov
COVERAGE_OUT := $(COVERAGE_BUILD)/coverage
COVERAGE_DATA := $(COVERAGE_OUT)/data
# The harness is built without optimization, so a top-level test runs about four times slower
COVERAGE_TEST_TIMEOUT ?= 900
COVERAGE_TARGETS := test-top $(patsubst dv/unit/%/unit.mk,test-unit-%,$(wildcard dv/unit/*/unit.mk))

# Hooks read by dv/tb.mk, the unit makefiles and their run scripts
ifneq ($(COVERAGE),)
COVERAGE_VFLAGS := --coverage-line -CFLAGS -O0 -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
COVERAGE_RUN := dv/coverage/run_one.sh $(COVERAGE_DATA)
export COVERAGE_RUN
endif

.PHONY: coverage coverage-report

# Run every test target with coverage, then merge and report
coverage:
	@rm -rf $(COVERAGE_DATA) $(COVERAGE_OUT)/logs
	@mkdir -p $(COVERAGE_DATA) $(COVERAGE_OUT)/logs
	@find rtl -name '*.sv' | sort | xargs sha1sum > $(COVERAGE_OUT)/rtl.sha1
	@start=$$(date +%s); failed=""; \
	for target in $(COVERAGE_TARGETS); do \
	  log=$(COVERAGE_OUT)/logs/$$target.log; \
	  echo "coverage: $$target, log $$log"; \
	  step=$$(date +%s); \
	  if $(MAKE) --no-print-directory $$target BUILD=$(COVERAGE_BUILD) COVERAGE=1 \
	    DV_TEST_TIMEOUT=$(COVERAGE_TEST_TIMEOUT) > $$log 2>&1; then \
	    echo "TEST coverage.run.$$target PASS $$(( $$(date +%s) - step )) s"; \
	  else \
	    failed="$$failed $$target"; \
	    echo "TEST coverage.run.$$target FAIL after $$(( $$(date +%s) - step )) s, see $$log"; \
	    grep -E '^TEST .* FAIL' $$log | head -n 10; \
	  fi; \
	done; \
	echo "coverage: all runs took $$(( $$(date +%s) - start )) s"; \
	status=0; \
	if sha1sum --check --quiet $(COVERAGE_OUT)/rtl.sha1 > $(COVERAGE_OUT)/rtl_changes.txt 2>&1; then \
	  echo "TEST coverage.rtl_stable PASS"; \
	else \
	  echo "TEST coverage.rtl_stable FAIL rtl/ changed during the run, see $(COVERAGE_OUT)/rtl_changes.txt"; status=1; \
	fi; \
	$(MAKE) --no-print-directory coverage-report || status=1; \
	if [ -n "$$failed" ]; then echo "coverage: failing targets:$$failed"; status=1; fi; \
	exit $$status

# Merge the data of every run and apply the exclusions
coverage-report:
	@files=$$(find $(COVERAGE_DATA) -name '*.dat' -size +0 | sort); \
	top_files=$$(find $(COVERAGE_DATA) -name 'rdl_tb.*.dat' -size +0 | sort); \
	empty=$$(find $(COVERAGE_DATA) -name '*.dat' -size 0 | wc -l); \
	status=0; \
	echo "coverage: merging $$(echo $$files | wc -w) data files"; \
	if [ -z "$$files" ]; then echo "TEST coverage.data FAIL no coverage data in $(COVERAGE_DATA)"; exit 1; fi; \
	if [ "$$empty" != 0 ]; then echo "TEST coverage.data FAIL $$empty runs stopped before writing their data"; status=1; fi; \
	$(VERILATOR_COVERAGE) --write $(COVERAGE_OUT)/merged.dat $$files > $(COVERAGE_OUT)/merge.log 2>&1 \
	  || { cat $(COVERAGE_OUT)/merge.log; echo "TEST coverage.data FAIL merge failed"; exit 1; }; \
	if [ -n "$$top_files" ]; then \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_OUT)/top.dat $$top_files >> $(COVERAGE_OUT)/merge.log 2>&1 \
	    && $(PYTHON) dv/coverage/report.py --data $(COVERAGE_OUT)/top.dat --exclusions dv/coverage/exclusions.txt \
	      --holes $(COVERAGE_OUT)/top_holes.txt \
	      --summary "top-level tests alone" > $(COVERAGE_OUT)/top_report.txt 2>&1; \
	  tail -n 1 $(COVERAGE_OUT)/top_report.txt; \
	fi; \
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_OUT)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt --holes $(COVERAGE_OUT)/holes.txt || status=1; \
	exit $$status
