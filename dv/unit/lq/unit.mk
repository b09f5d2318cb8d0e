# Load queue unit testbench

BUILD ?= build
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang

LQ_UNIT_DIR := $(BUILD)/unit_lq
LQ_UNIT_RTL := rtl/pkg/rdl_pkg.sv rtl/rchk/rdl_rchk_pkg.sv rtl/common/rdl_rf_1r1w.sv \
	rtl/common/rdl_rf_pair.sv rtl/models/fakeregfile_32x46.sv rtl/lq/rdl_lq_pkg.sv rtl/lq/rdl_lq_select.sv rtl/lq/rdl_lq_barrier.sv rtl/lq/rdl_lq_issue.sv rtl/lq/rdl_lq_status.sv rtl/lq/rdl_lq_cross.sv rtl/lq/rdl_lq_entries.sv rtl/lq/rdl_lq.sv
LQ_UNIT_SOURCES := $(LQ_UNIT_RTL) rtl/lq/rdl_lq.f rtl/assert/rdl_lq_checker.sv \
	dv/unit/lq/rdl_lq_model_pkg.sv dv/unit/lq/rdl_lq_tb.sv dv/unit/lq/rdl_lq_tb.f \
	dv/unit/lq/rdl_lq_waivers.vlt dv/unit/lq/unit.mk
# Compile without optimization. The simulator inlines the testbench tasks into one coroutine of about
# 109,000 lines, which takes the compiler about 470 s at -O1 and 25 s at -O0, while the 15 runs take
# about 85 s at -O0 against 27 s at -O1.
LQ_UNIT_FLAGS := --binary --timing --assert -j 2 --top-module rdl_lq_tb \
	-x-initial unique -x-assign unique -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
	dv/unit/lq/rdl_lq_waivers.vlt -f dv/unit/lq/rdl_lq_tb.f
LQ_UNIT_CASES := full_queue flush_alloc_retire same_cycle_wake split_part three_picks \
	load_pipe_marks side_three fill_wake random
LQ_UNIT_SEEDS := 1 2 3
LQ_UNIT_CYCLES ?= 20000
LQ_UNIT_COVERAGE_CYCLES ?= 50000
# Wall-clock limit of one run. A random run of the unoptimized build with coverage counters took over
# 60 s on a machine loaded by the rest of make test.
LQ_UNIT_TIMEOUT ?= 300

.PHONY: test-unit-lq lint-unit-lq coverage-unit-lq

# Lint the unit, then the testbench in a second front end
lint-unit-lq:
	@echo "lq: verilator -Wall on rdl_lq"
	@$(VERILATOR) --lint-only -Wall --top-module rdl_lq dv/unit/lq/rdl_lq_waivers.vlt $(LQ_UNIT_RTL)
	@echo "lq: slang on rdl_lq with its checker and testbench"
	@$(SLANG) -q --top rdl_lq_tb -f dv/unit/lq/rdl_lq_tb.f
	@echo "lq: lint clean"

$(LQ_UNIT_DIR)/Vrdl_lq_tb: $(LQ_UNIT_SOURCES) $(COVERAGE_STAMP)
	@mkdir -p $(LQ_UNIT_DIR)
	@echo "lq: building the testbench in $(LQ_UNIT_DIR)"
	@$(VERILATOR) $(LQ_UNIT_FLAGS) $(COVERAGE_VFLAGS) -Mdir $(LQ_UNIT_DIR)/obj -o ../Vrdl_lq_tb \
		> $(LQ_UNIT_DIR)/build.log 2>&1 || (tail -n 30 $(LQ_UNIT_DIR)/build.log; exit 1)

# Run every case with every seed from a random initial state
test-unit-lq: $(LQ_UNIT_DIR)/Vrdl_lq_tb
	@passed=0; failed=0; \
	for case in $(LQ_UNIT_CASES); do \
	  for seed in $(LQ_UNIT_SEEDS); do \
	    case " $(strip $(UNIT_TESTS)) " in "  "|*" lq.$$case.seed$$seed "*) ;; *) continue ;; esac; \
	    log=$(LQ_UNIT_DIR)/$$case.seed$$seed.log; \
	    timeout $(LQ_UNIT_TIMEOUT) $(COVERAGE_RUN) $(LQ_UNIT_DIR)/Vrdl_lq_tb +test=$$case +seed=$$seed +cycles=$(LQ_UNIT_CYCLES) \
	      +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	    status=$$?; \
	    count=$$(grep -c "^TEST lq\.$$case " $$log); \
	    if [ "$$count" = 1 ] && grep -q "^TEST lq\.$$case PASS$$" $$log; then \
	      passed=$$((passed + 1)); echo "TEST lq.$$case.seed$$seed PASS"; \
	    else \
	      failed=$$((failed + 1)); echo "TEST lq.$$case.seed$$seed FAIL exit status $$status, see $$log"; \
	      grep "^TEST lq\.\|ERROR\|Assertion\|Error\|Fatal" $$log | head -n 10; \
	    fi; \
	  done; \
	done; \
	echo "lq: $$passed passed, $$failed failed"; \
	[ $$failed = 0 ]

# Line and branch coverage from one long random run
$(LQ_UNIT_DIR)/coverage/Vrdl_lq_tb: $(LQ_UNIT_SOURCES)
	@mkdir -p $(LQ_UNIT_DIR)/coverage
	@echo "lq: building the testbench with coverage"
	@$(VERILATOR) $(LQ_UNIT_FLAGS) --coverage-line -Mdir $(LQ_UNIT_DIR)/coverage/obj \
		-o ../Vrdl_lq_tb > $(LQ_UNIT_DIR)/coverage/build.log 2>&1 \
		|| (tail -n 30 $(LQ_UNIT_DIR)/coverage/build.log; exit 1)

coverage-unit-lq: $(LQ_UNIT_DIR)/coverage/Vrdl_lq_tb
	@echo "lq: coverage run of $(LQ_UNIT_COVERAGE_CYCLES) random cycles"
	@$(LQ_UNIT_DIR)/coverage/Vrdl_lq_tb +test=random +seed=11 +cycles=$(LQ_UNIT_COVERAGE_CYCLES) \
		+verilator+rand+reset+2 +verilator+seed+11 \
		+verilator+coverage+file+$(LQ_UNIT_DIR)/coverage/coverage.dat \
		> $(LQ_UNIT_DIR)/coverage/run.log 2>&1 || (tail -n 20 $(LQ_UNIT_DIR)/coverage/run.log; exit 1)
	@grep -q "^TEST lq.random PASS$$" $(LQ_UNIT_DIR)/coverage/run.log
	@rm -rf $(LQ_UNIT_DIR)/coverage/annotated
	@$(VERILATOR_COVERAGE) --annotate $(LQ_UNIT_DIR)/coverage/annotated --annotate-min 1 \
		$(LQ_UNIT_DIR)/coverage/coverage.dat > $(LQ_UNIT_DIR)/coverage/summary.txt
	@for name in rdl_lq.sv rdl_lq_entries.sv; do \
	  file=$(LQ_UNIT_DIR)/coverage/annotated/$$name; \
	  total=$$(grep -cE '^[ %][0-9]{6}' $$file); \
	  missed=$$(grep -cE '^%[0-9]{6}' $$file); \
	  echo "lq: $$name $$((total - missed)) of $$total lines with coverage points hit"; \
	  grep -nE '^%[0-9]{6}' $$file || true; \
	done

# Simulator bench with the checker bound
SIM_BENCHES += lq
SIM_TOP_lq := rdl_lq_tb
SIM_ARGS_lq := +test=random +seed=2 +cycles=20000
SIM_FILES_lq := $(LQ_UNIT_RTL) rtl/assert/rdl_lq_checker.sv dv/unit/lq/rdl_lq_model_pkg.sv dv/unit/lq/rdl_lq_tb.sv
