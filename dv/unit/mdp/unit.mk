# Predictor unit testbench

BUILD ?= build
VERILATOR ?= verilator
SLANG ?= slang

MDP_UNIT_DIR := $(BUILD)/unit_mdp
MDP_UNIT_BIN := $(MDP_UNIT_DIR)/Vtb_rdl_mdp
MDP_RTL_SOURCES := \
	rtl/pkg/rdl_pkg.sv \
	rtl/models/fakeregfile_64x64.sv \
	rtl/common/rdl_rf_1r1w.sv \
	rtl/mdp/rdl_mdp_pkg.sv \
	rtl/mdp/rdl_mdp_read.sv \
	rtl/mdp/rdl_mdp_update.sv \
	rtl/mdp/rdl_mdp_monitor.sv \
	rtl/mdp/rdl_mdp.sv \
	rtl/assert/rdl_mdp_checker.sv
MDP_UNIT_SOURCES := $(MDP_RTL_SOURCES) dv/unit/mdp/tb_rdl_mdp.sv
MDP_UNIT_FLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique
# Each case runs once with its own fixed seed
MDP_UNIT_CASES := three_ports:1 alias_collision:2 success_equal:3 policies:4 monitor_rate:5 \
	random_pairs:11 \
	random_updates:12 random_flush:13 random_mode:14 random_clear:15 random_reset:16

.PHONY: test-unit-mdp lint-unit-mdp

# Lint the unit with its checker
lint-unit-mdp:
	@mkdir -p $(MDP_UNIT_DIR)
	@echo "mdp: lint with verilator and slang"
	@if $(VERILATOR) --lint-only -Wall --assert --top-module rdl_mdp rtl/lint/rdl_top.vlt \
	    $(MDP_RTL_SOURCES) > $(MDP_UNIT_DIR)/lint-verilator.log 2>&1 \
	  && $(SLANG) --top rdl_mdp $(MDP_RTL_SOURCES) > $(MDP_UNIT_DIR)/lint-slang.log 2>&1 \
	  && ! grep -q "warning:" $(MDP_UNIT_DIR)/lint-slang.log; \
	  then echo "TEST mdp.lint PASS"; \
	  else cat $(MDP_UNIT_DIR)/lint-verilator.log $(MDP_UNIT_DIR)/lint-slang.log; \
	    echo "TEST mdp.lint FAIL warnings or errors"; exit 1; fi

$(MDP_UNIT_BIN): $(MDP_UNIT_SOURCES) dv/unit/mdp/unit.mk $(COVERAGE_STAMP)
	@mkdir -p $(MDP_UNIT_DIR)
	@echo "mdp: building the testbench"
	@$(VERILATOR) $(MDP_UNIT_FLAGS) $(COVERAGE_VFLAGS) --top-module tb_rdl_mdp --Mdir $(MDP_UNIT_DIR)/obj \
		-o ../Vtb_rdl_mdp $(MDP_UNIT_SOURCES) > $(MDP_UNIT_DIR)/build.log 2>&1 \
		|| { tail -n 30 $(MDP_UNIT_DIR)/build.log; echo "TEST mdp.build FAIL see $(MDP_UNIT_DIR)/build.log"; exit 1; }

test-unit-mdp: lint-unit-mdp $(MDP_UNIT_BIN)
	@bash dv/unit/common/run_unit.sh mdp 60 $(MDP_UNIT_BIN) $(MDP_UNIT_DIR) $(foreach r,$(MDP_UNIT_CASES),"$(subst :, ,$(r))")

# Simulator bench with the checker bound
SIM_BENCHES += mdp
SIM_TOP_mdp := tb_rdl_mdp
SIM_ARGS_mdp := +case=random_pairs +seed=11
SIM_FILES_mdp := $(MDP_UNIT_SOURCES)
