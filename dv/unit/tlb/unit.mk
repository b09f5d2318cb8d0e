# DTLB, PMP and walker port unit tests

# Cases and seeds, one run each
TLB_UNIT_RUNS := "perm 1" "pmp 1" "sfence 1" "reset 1" "random 1" "random 2" "random 3" "random 4" \
	"multi_miss 1" "multi_miss 2"

BUILD ?= build

TLB_BUILD := $(BUILD)/unit_tlb
TLB_BINARY := $(TLB_BUILD)/obj/Vrdl_tlb_tb
TLB_SOURCES := rtl/pkg/rdl_pkg.sv $(shell cat rtl/tlb/rdl_tlb.f) rtl/top/rdl_top_csr.sv \
	rtl/assert/rdl_tlb_checker.sv dv/unit/tlb/rdl_tlb_tb.sv dv/unit/tlb/rdl_tlb_tb.f

# The testbench runs for seconds, so its C++ is built without optimization
TLB_VERILATOR_FLAGS := --binary --timing --assert -j 2 --top-module rdl_tlb_tb \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: test-unit-tlb lint-unit-tlb

$(TLB_BINARY): $(TLB_SOURCES) $(COVERAGE_STAMP)
	@echo "tlb: building the testbench"
	@mkdir -p $(TLB_BUILD)
	verilator $(TLB_VERILATOR_FLAGS) $(COVERAGE_VFLAGS) -f dv/unit/tlb/rdl_tlb_tb.f \
		--Mdir $(TLB_BUILD)/obj -o Vrdl_tlb_tb > $(TLB_BUILD)/build.log 2>&1 \
		|| (tail -n 30 $(TLB_BUILD)/build.log; exit 1)

lint-unit-tlb:
	@echo "tlb: lint"
	verilator --lint-only -Wall dv/unit/tlb/rdl_tlb_waivers.vlt rtl/pkg/rdl_pkg.sv \
		$(shell cat rtl/tlb/rdl_tlb.f) --top-module rdl_tlb
	slang --quiet rtl/pkg/rdl_pkg.sv $(shell cat rtl/tlb/rdl_tlb.f) rtl/top/rdl_top_csr.sv \
		rtl/assert/rdl_tlb_checker.sv

test-unit-tlb: lint-unit-tlb $(TLB_BINARY)
	bash dv/unit/common/run_unit.sh tlb 300 $(TLB_BINARY) $(TLB_BUILD)/logs $(TLB_UNIT_RUNS)

# Simulator bench with the checker bound
SIM_BENCHES += tlb
SIM_TOP_tlb := rdl_tlb_tb
SIM_ARGS_tlb := +case=random +seed=1
SIM_FILES_tlb := $(filter %.sv,$(TLB_SOURCES))
