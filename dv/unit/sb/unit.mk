# Store buffer unit testbenches

BUILD ?= build
VERILATOR ?= verilator
RTL_ROOT ?= rtl

SB_UNIT_DIR := $(BUILD)/unit_sb
SB_UNIT_RTL := $(RTL_ROOT)/pkg/rdl_pkg.sv $(RTL_ROOT)/common/rdl_ring_ptr.sv $(RTL_ROOT)/sb/rdl_sb_amo.sv \
	$(RTL_ROOT)/sb/rdl_sb_atomic.sv $(RTL_ROOT)/sb/rdl_sb.sv \
	dv/unit/common/rdl_ring_model_pkg.sv \
	dv/unit/common/rdl_unit_result_pkg.sv \
	$(RTL_ROOT)/assert/rdl_sb_checker.sv
SB_UNIT_BENCHES := tb_rdl_sb tb_rdl_sb_atomic
SB_UNIT_CASES := tb_rdl_sb:random_traffic tb_rdl_sb:full_urgent tb_rdl_sb:coalesce_start \
	tb_rdl_sb:reset_traffic tb_rdl_sb:back_to_back tb_rdl_sb:way_drop tb_rdl_sb:lookup_merge tb_rdl_sb_atomic:amo_ops tb_rdl_sb_atomic:lr_sc tb_rdl_sb_atomic:fences \
	tb_rdl_sb_atomic:check_stall tb_rdl_sb_atomic:mixed_reset \
	tb_rdl_sb_atomic:alu_sweep
SB_UNIT_SEEDS := 1 7 23

.PHONY: test-unit-sb

$(SB_UNIT_DIR)/V%: dv/unit/sb/%.sv dv/unit/sb/tb_rdl_sb_ports.svh dv/unit/sb/tb_rdl_sb_steps.svh $(SB_UNIT_RTL) dv/unit/sb/unit.mk $(COVERAGE_STAMP)
	@mkdir -p $(SB_UNIT_DIR)
	@echo "sb: building $*, log $(SB_UNIT_DIR)/$*.build.log"
	@$(VERILATOR) --binary --timing --assert --unroll-count 4 -j 2 -Wno-fatal -Idv/unit/sb $(COVERAGE_VFLAGS) --top-module $* \
		-Mdir $(SB_UNIT_DIR)/obj_$* -o ../V$* $(SB_UNIT_RTL) dv/unit/sb/$*.sv > $(SB_UNIT_DIR)/$*.build.log 2>&1 \
		|| (tail -n 30 $(SB_UNIT_DIR)/$*.build.log; echo "TEST sb.build FAIL $* did not build"; exit 1)

# Run every case with every seed and random initial state
test-unit-sb: $(addprefix $(SB_UNIT_DIR)/V,$(SB_UNIT_BENCHES))
	@passed=0; failed=0; \
	for entry in $(SB_UNIT_CASES); do \
	  bench=$${entry%%:*}; case=$${entry#*:}; \
	  for seed in $(SB_UNIT_SEEDS); do \
	    case " $(strip $(UNIT_TESTS)) " in "  "|*" sb.$$case.seed$$seed "*) ;; *) continue ;; esac; \
	    log=$(SB_UNIT_DIR)/$$case.seed$$seed.log; \
	    timeout 60 $(COVERAGE_RUN) $(SB_UNIT_DIR)/V$$bench +test=$$case +verilator+rand+reset+2 \
	      +verilator+seed+$$seed > $$log 2>&1; \
	    status=$$?; \
	    count=$$(grep -c "^TEST sb\.$$case " $$log); \
	    if [ "$$count" = 1 ] && grep -q "^TEST sb\.$$case PASS$$" $$log; then \
	      passed=$$((passed + 1)); echo "TEST sb.$$case.seed$$seed PASS"; \
	    else \
	      failed=$$((failed + 1)); echo "TEST sb.$$case.seed$$seed FAIL exit status $$status, see $$log"; \
	      grep "^TEST sb\.\|mismatch\|Assertion\|Error" $$log | head -n 10; \
	    fi; \
	  done; \
	done; \
	echo "sb: $$passed passed, $$failed failed"; \
	[ $$failed = 0 ]

# Simulator benches with the checker bound
SIM_BENCHES += sb sb_atomic
SIM_TOP_sb := tb_rdl_sb
SIM_ARGS_sb := +test=random_traffic
SIM_FILES_sb := $(SB_UNIT_RTL) dv/unit/sb/tb_rdl_sb.sv
SIM_TOP_sb_atomic := tb_rdl_sb_atomic
SIM_ARGS_sb_atomic := +test=mixed_reset
SIM_FILES_sb_atomic := $(SB_UNIT_RTL) dv/unit/sb/tb_rdl_sb_atomic.sv
