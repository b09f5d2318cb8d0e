# Store queue unit testbench

BUILD ?= build
VERILATOR ?= verilator
RTL_ROOT ?= rtl

SQ_UNIT_DIR := $(BUILD)/unit_sq
SQ_UNIT_SOURCES := $(RTL_ROOT)/pkg/rdl_pkg.sv $(RTL_ROOT)/rchk/rdl_rchk_pkg.sv $(RTL_ROOT)/common/rdl_ring_ptr.sv \
	$(RTL_ROOT)/common/rdl_rf_1r1w.sv $(RTL_ROOT)/common/rdl_rf_pair.sv $(RTL_ROOT)/models/fakeregfile_32x46.sv \
	$(addprefix $(RTL_ROOT)/sq/,rdl_sq_pkg.sv rdl_sq_cross.sv rdl_sq_pick.sv rdl_sq_fwd.sv rdl_sq_stage.sv rdl_sq_commit.sv rdl_sq.sv) \
	$(RTL_ROOT)/assert/rdl_sq_checker.sv \
	dv/unit/common/rdl_ring_model_pkg.sv \
	dv/unit/common/rdl_unit_result_pkg.sv \
	dv/unit/sq/tb_rdl_sq.sv
SQ_UNIT_CASES := random_traffic full_empty flush_alloc_retire reset_traffic atomics split_stores way_drop
SQ_UNIT_SEEDS := 1 7 23

.PHONY: test-unit-sq

$(SQ_UNIT_DIR)/Vtb_rdl_sq: $(SQ_UNIT_SOURCES) dv/unit/sq/unit.mk $(COVERAGE_STAMP)
	@mkdir -p $(SQ_UNIT_DIR)
	@echo "sq: building the testbench, log $(SQ_UNIT_DIR)/build.log"
	@$(VERILATOR) --binary --timing --assert --unroll-count 4 -j 2 -Wno-fatal $(COVERAGE_VFLAGS) --top-module tb_rdl_sq \
		-Mdir $(SQ_UNIT_DIR)/obj -o ../Vtb_rdl_sq $(SQ_UNIT_SOURCES) > $(SQ_UNIT_DIR)/build.log 2>&1 \
		|| (tail -n 30 $(SQ_UNIT_DIR)/build.log; echo "TEST sq.build FAIL testbench did not build"; exit 1)

# Run every case with every seed and random initial state
test-unit-sq: $(SQ_UNIT_DIR)/Vtb_rdl_sq
	@passed=0; failed=0; \
	for case in $(SQ_UNIT_CASES); do \
	  for seed in $(SQ_UNIT_SEEDS); do \
	    case " $(strip $(UNIT_TESTS)) " in "  "|*" sq.$$case.seed$$seed "*) ;; *) continue ;; esac; \
	    log=$(SQ_UNIT_DIR)/$$case.seed$$seed.log; \
	    timeout 60 $(COVERAGE_RUN) $(SQ_UNIT_DIR)/Vtb_rdl_sq +test=$$case +verilator+rand+reset+2 \
	      +verilator+seed+$$seed > $$log 2>&1; \
	    status=$$?; \
	    count=$$(grep -c "^TEST sq\.$$case " $$log); \
	    if [ "$$count" = 1 ] && grep -q "^TEST sq\.$$case PASS$$" $$log; then \
	      passed=$$((passed + 1)); echo "TEST sq.$$case.seed$$seed PASS"; \
	    else \
	      failed=$$((failed + 1)); echo "TEST sq.$$case.seed$$seed FAIL exit status $$status, see $$log"; \
	      grep "^TEST sq\.\|mismatch\|Assertion\|Error" $$log | head -n 10; \
	    fi; \
	  done; \
	done; \
	echo "sq: $$passed passed, $$failed failed"; \
	[ $$failed = 0 ]

# Simulator benches with the checker bound
SIM_BENCHES += sq sq_split
SIM_TOP_sq := tb_rdl_sq
SIM_ARGS_sq := +test=random_traffic
SIM_FILES_sq := $(SQ_UNIT_SOURCES)
SIM_TOP_sq_split := tb_rdl_sq
SIM_ARGS_sq_split := +test=split_stores
SIM_FILES_sq_split := $(SQ_UNIT_SOURCES)
