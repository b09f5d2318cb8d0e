# Retire check unit testbench

BUILD ?= build
VERILATOR ?= verilator

RCHK_UNIT_DIR := $(BUILD)/unit_rchk
RCHK_UNIT_SOURCES := rtl/pkg/rdl_pkg.sv rtl/rchk/rdl_rchk_pkg.sv rtl/rchk/rdl_rchk_entry.sv \
	rtl/rchk/rdl_rchk.sv rtl/assert/rdl_rchk_checker.sv dv/unit/rchk/tb_rdl_rchk.sv
RCHK_UNIT_CASES := random rewrite_match partial_overlap pair_same_byte boundary_age mark_line \
	mark_pipe back_to_back split_pair split_load part_load
RCHK_UNIT_SEEDS := 1 7 23

.PHONY: test-unit-rchk

$(RCHK_UNIT_DIR)/Vtb_rdl_rchk: $(RCHK_UNIT_SOURCES) dv/unit/rchk/unit.mk $(COVERAGE_STAMP)
	@mkdir -p $(RCHK_UNIT_DIR)
	@echo "rchk: building the testbench, log $(RCHK_UNIT_DIR)/build.log"
	@$(VERILATOR) --binary --timing --assert --unroll-count 4 -j 2 -Wno-fatal $(COVERAGE_VFLAGS) --top-module tb_rdl_rchk \
		-Mdir $(RCHK_UNIT_DIR)/obj -o ../Vtb_rdl_rchk $(RCHK_UNIT_SOURCES) \
		> $(RCHK_UNIT_DIR)/build.log 2>&1 \
		|| (tail -n 30 $(RCHK_UNIT_DIR)/build.log; echo "TEST rchk.build FAIL testbench did not build"; exit 1)

# Run every case with every seed and random initial state
test-unit-rchk: $(RCHK_UNIT_DIR)/Vtb_rdl_rchk
	@failed=0; \
	for case in $(RCHK_UNIT_CASES); do \
	  case " $(strip $(UNIT_TESTS)) " in "  "|*" rchk.$$case "*) ;; *) continue ;; esac; \
	  reason=""; \
	  for seed in $(RCHK_UNIT_SEEDS); do \
	    log=$(RCHK_UNIT_DIR)/$$case.seed$$seed.log; \
	    echo "rchk: $$case seed $$seed"; \
	    timeout 60 $(COVERAGE_RUN) $(RCHK_UNIT_DIR)/Vtb_rdl_rchk +test=$$case +verilator+rand+reset+2 \
	      +verilator+seed+$$seed > $$log 2>&1; \
	    status=$$?; \
	    count=$$(grep -c "^TEST rchk\.$$case " $$log); \
	    if [ "$$count" != 1 ]; then \
	      reason="seed $$seed: $$count result lines, exit status $$status, see $$log"; \
	    elif grep -q "Assertion failed\|%Error" $$log; then \
	      reason="seed $$seed: $$(grep -m1 "Assertion failed\|%Error" $$log)"; \
	    elif ! grep -q "^TEST rchk\.$$case PASS$$" $$log; then \
	      reason="seed $$seed: $$(grep "^TEST rchk\.$$case " $$log | cut -d' ' -f4-)"; \
	    elif [ $$status != 0 ]; then \
	      reason="seed $$seed: exit status $$status, see $$log"; \
	    fi; \
	    [ -z "$$reason" ] || break; \
	  done; \
	  if [ -z "$$reason" ]; then \
	    echo "TEST rchk.$$case PASS"; \
	  else \
	    failed=$$((failed + 1)); echo "TEST rchk.$$case FAIL $$reason"; \
	  fi; \
	done; \
	[ $$failed = 0 ]

# Simulator bench with the checker bound
SIM_BENCHES += rchk
SIM_TOP_rchk := tb_rdl_rchk
SIM_ARGS_rchk := +test=random
SIM_FILES_rchk := $(RCHK_UNIT_SOURCES)
