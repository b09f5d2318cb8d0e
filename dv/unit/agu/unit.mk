# Address pipe and translation unit tests

# Cases and seeds, one run each
AGU_UNIT_RUNS := "load_to_use 1" "faults 1" "split_load 1" "priority 1" "flush 1" "drain_fairness 1" "tlb_bare 1" "range_edges 1" "store_writeback 1" "load_pipe 1" "kept_range 1" "bank_age 1" "monitor 1" "random 1" "random 2" "random 3" "random 4" "way_drop 1"

BUILD ?= build

AGU_BUILD := $(BUILD)/unit_agu
AGU_BINARY := $(AGU_BUILD)/obj/Vrdl_agu_tb
AGU_SOURCES := rtl/pkg/rdl_pkg.sv rtl/rchk/rdl_rchk_pkg.sv $(shell cat rtl/agu/rdl_agu.f) $(shell cat rtl/tlb/rdl_tlb.f) \
	rtl/assert/rdl_agu_checker.sv rtl/assert/rdl_tlb_checker.sv \
	dv/unit/agu/rdl_agu_tb.sv dv/unit/agu/rdl_agu_waivers.vlt dv/unit/agu/rdl_agu_tb.f

# The testbench runs for seconds, so its C++ is built without optimization
AGU_VERILATOR_FLAGS := --binary --timing --assert -j 2 --top-module rdl_agu_tb \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-unit-agu lint-unit-agu

$(AGU_BINARY): $(AGU_SOURCES) $(COVERAGE_STAMP)
	@echo "agu: building the testbench"
	@mkdir -p $(AGU_BUILD)
	verilator $(AGU_VERILATOR_FLAGS) $(COVERAGE_VFLAGS) -f dv/unit/agu/rdl_agu_tb.f \
		--Mdir $(AGU_BUILD)/obj -o Vrdl_agu_tb > $(AGU_BUILD)/build.log 2>&1 \
		|| (tail -n 30 $(AGU_BUILD)/build.log; exit 1)

lint-unit-agu:
	@echo "agu: lint"
	verilator --lint-only -Wall dv/unit/agu/rdl_agu_waivers.vlt rtl/pkg/rdl_pkg.sv \
		rtl/rchk/rdl_rchk_pkg.sv $(shell cat rtl/agu/rdl_agu.f) --top-module rdl_agu
	verilator --lint-only -Wall dv/unit/agu/rdl_agu_waivers.vlt rtl/pkg/rdl_pkg.sv \
		$(shell cat rtl/tlb/rdl_tlb.f) --top-module rdl_tlb
	slang --quiet rtl/pkg/rdl_pkg.sv rtl/rchk/rdl_rchk_pkg.sv $(shell cat rtl/agu/rdl_agu.f) $(shell cat rtl/tlb/rdl_tlb.f) \
		rtl/assert/rdl_agu_checker.sv rtl/assert/rdl_tlb_checker.sv

test-unit-agu: lint-unit-agu $(AGU_BINARY)
	bash dv/unit/common/run_unit.sh agu 60 $(AGU_BINARY) $(AGU_BUILD)/logs $(AGU_UNIT_RUNS)

# Simulator bench with the checkers bound
SIM_BENCHES += agu
SIM_TOP_agu := rdl_agu_tb
SIM_ARGS_agu := +case=random +seed=1
SIM_FILES_agu := $(filter %.sv,$(AGU_SOURCES))
