# Store buffer unit testbench

BUILD ?= build
VERILATOR ?= verilator
RTL_ROOT ?= rtl

SB_UNIT_DIR := $(BUILD)/unit_sb
SB_UNIT_SOURCES := $(RTL_ROOT)/pkg/rdl_pkg.sv $(RTL_ROOT)/common/rdl_ring_ptr.sv $(RTL_ROOT)/sb/rdl_sb.sv \
	dv/unit/common/rdl_ring_model_pkg.sv \
	$(RTL_ROOT)/assert/rdl_sb_checker.sv \
	dv/unit/sb/tb_rdl_sb.sv
SB_UNIT_CASES := random_traffic full_urgent coalesce_grant reset_traffic
SB_UNIT_SEEDS := 1 7 23

.PHONY: test-unit-sb

$(SB_UNIT_DIR)/Vtb_rdl_sb: $(SB_UNIT_SOURCES) dv/unit/sb/unit.mk
	@mkdir -p $(SB_UNIT_DIR)
	@echo "sb: building the testbench, log $(SB_UNIT_DIR)/build.log"
	@$(VERILATOR) --binary --timing --assert --unroll-count 4 -j 2 -Wno-fatal $(COVERAGE_VFLAGS) --top-module tb_rdl_sb \
		-Mdir $(SB_UNIT_DIR)/obj -o ../Vtb_rdl_sb $(SB_UNIT_SOURCES) > $(SB_UNIT_DIR)/build.log 2>&1 \
		|| (tail -n 30 $(SB_UNIT_DIR)/build.log; echo "TEST sb.build FAIL testbench did not build"; exit 1)

# Run every case with every seed and random initial state
test-unit-sb: $(SB_UNIT_DIR)/Vtb_rdl_sb
	@passed=0; failed=0; \
	for case in $(SB_UNIT_CASES); do \
	  for seed in $(SB_UNIT_SEEDS); do \
	    log=$(SB_UNIT_DIR)/$$case.seed$$seed.log; \
	    timeout 60 $(COVERAGE_RUN) $(SB_UNIT_DIR)/Vtb_rdl_sb +test=$$case +verilator+rand+reset+2 \
	      +verilator+seed+$$seed > $$log 2>&1; \
	    count=$$(grep -c "^TEST sb\.$$case " $$log); \
	    if [ "$$count" = 1 ] && grep -q "^TEST sb\.$$case PASS$$" $$log; then \
	      passed=$$((passed + 1)); echo "TEST sb.$$case.seed$$seed PASS"; \
	    else \
	      failed=$$((failed + 1)); echo "TEST sb.$$case.seed$$seed FAIL see $$log"; \
	      grep "^TEST sb\.\|mismatch\|Assertion\|Error" $$log | head -n 10; \
	    fi; \
	  done; \
	done; \
	echo "sb: $$passed passed, $$failed failed"; \
	[ $$failed = 0 ]
