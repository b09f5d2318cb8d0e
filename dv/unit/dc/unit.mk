# Data cache unit tests

BUILD ?= build

DC_UNIT_DIR := $(BUILD)/unit_dc
DC_UNIT_BIN := $(DC_UNIT_DIR)/obj/Vtb_rdl_dc
DC_RAM_BIN := $(DC_UNIT_DIR)/ram_obj/Vtb_rdl_ram
DC_SNOOP_BIN := $(DC_UNIT_DIR)/snoop_obj/Vtb_rdl_coh_snoop
DC_SNOOP_CASES := snoop_states snoop_victim snoop_pin snoop_drain snoop_drain_pair snoop_resv snoop_pin_lr snoop_pin_lr_spin snoop_copy snoop_backpressure
DC_UNIT_CASES := basic conflict line_ops random reset drain_pipeline drain_victim_tag drain_victim_data drain_victim_wb bank_order plru_three
DC_UNIT_SEEDS := 1 7 23
DC_UNIT_FLAGS := --binary --timing --assert -j 2 --x-assign unique --x-initial unique --unroll-count 2 -Idv/unit/dc
DC_PORTS := dv/unit/dc/tb_rdl_dc_ports.svh

DC_CACHE_SOURCES := \
	rtl/pkg/rdl_pkg.sv \
	rtl/models/fakeram_256x64.sv \
	rtl/models/fakeram7_64x28.sv \
	rtl/common/rdl_sram_1p.sv \
	rtl/dc/rdl_dc_bank.sv \
	rtl/dc/rdl_dc_tag_copy.sv \
	rtl/dc/rdl_dc_victim.sv \
	rtl/dc/rdl_dc_state.sv \
	rtl/dc/rdl_dc_pin.sv \
	rtl/dc/rdl_dc_drain.sv \
	rtl/dc/rdl_dc.sv

DC_UNIT_SOURCES := $(DC_CACHE_SOURCES) \
	rtl/assert/rdl_dc_checker.sv \
	dv/unit/dc/tb_rdl_dc.sv

DC_SNOOP_SOURCES := $(DC_CACHE_SOURCES) \
	rtl/coh/rdl_coh_resv.sv \
	rtl/coh/rdl_coh.sv \
	rtl/assert/rdl_dc_checker.sv \
	rtl/assert/rdl_coh_checker.sv \
	dv/unit/dc/tb_rdl_coh_snoop.sv

DC_RAM_SOURCES := \
	rtl/models/fakeram_256x64.sv \
	rtl/models/fakeram7_64x28.sv \
	rtl/models/fakeregfile_64x64.sv \
	rtl/common/rdl_sram_1p.sv \
	rtl/common/rdl_rf_1r1w.sv \
	dv/unit/dc/tb_rdl_ram_lane.sv \
	dv/unit/dc/tb_rdl_ram.sv

.PHONY: test-unit-dc

$(DC_UNIT_BIN): $(DC_UNIT_SOURCES) $(DC_PORTS) dv/unit/dc/unit.mk $(COVERAGE_STAMP)
	@mkdir -p $(DC_UNIT_DIR)
	verilator $(DC_UNIT_FLAGS) $(COVERAGE_VFLAGS) --top-module tb_rdl_dc --Mdir $(DC_UNIT_DIR)/obj \
		-o Vtb_rdl_dc $(DC_UNIT_SOURCES) > $(DC_UNIT_DIR)/build.log 2>&1 || \
		{ cat $(DC_UNIT_DIR)/build.log; exit 1; }

$(DC_RAM_BIN): $(DC_RAM_SOURCES) dv/unit/dc/unit.mk $(COVERAGE_STAMP)
	@mkdir -p $(DC_UNIT_DIR)
	verilator $(DC_UNIT_FLAGS) $(COVERAGE_VFLAGS) --top-module tb_rdl_ram --Mdir $(DC_UNIT_DIR)/ram_obj \
		-o Vtb_rdl_ram $(DC_RAM_SOURCES) > $(DC_UNIT_DIR)/ram_build.log 2>&1 || \
		{ cat $(DC_UNIT_DIR)/ram_build.log; exit 1; }

$(DC_SNOOP_BIN): $(DC_SNOOP_SOURCES) $(DC_PORTS) dv/unit/dc/unit.mk $(COVERAGE_STAMP)
	@mkdir -p $(DC_UNIT_DIR)
	verilator $(DC_UNIT_FLAGS) $(COVERAGE_VFLAGS) --top-module tb_rdl_coh_snoop --Mdir $(DC_UNIT_DIR)/snoop_obj \
		-o Vtb_rdl_coh_snoop $(DC_SNOOP_SOURCES) > $(DC_UNIT_DIR)/snoop_build.log 2>&1 || \
		{ cat $(DC_UNIT_DIR)/snoop_build.log; exit 1; }

DC_SNOOP_SEEDS := 5 6
DC_RUN := bash dv/unit/common/run_unit.sh --seed-names dc 60

test-unit-dc: $(DC_UNIT_BIN) $(DC_RAM_BIN) $(DC_SNOOP_BIN)
	$(DC_RUN) $(DC_RAM_BIN) $(DC_UNIT_DIR) "ram 3"
	$(DC_RUN) $(DC_SNOOP_BIN) $(DC_UNIT_DIR) $(foreach c,$(DC_SNOOP_CASES),$(foreach s,$(DC_SNOOP_SEEDS),"$(c) $(s)"))
	$(DC_RUN) $(DC_UNIT_BIN) $(DC_UNIT_DIR) $(foreach c,$(DC_UNIT_CASES),$(foreach s,$(DC_UNIT_SEEDS),"$(c) $(s)"))

# Simulator benches with the checkers bound
SIM_BENCHES += dc dc_snoop
SIM_TOP_dc := tb_rdl_dc
SIM_ARGS_dc := +case=random +seed=1
SIM_FILES_dc := $(DC_UNIT_SOURCES)
SIM_TOP_dc_snoop := tb_rdl_coh_snoop
SIM_ARGS_dc_snoop := +case=snoop_drain +seed=5
SIM_FILES_dc_snoop := $(DC_SNOOP_SOURCES)
