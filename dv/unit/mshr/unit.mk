# Unit test of rdl_mshr with rdl_coh

BUILD ?= build
MSHR_UNIT_DIR := dv/unit/mshr
MSHR_UNIT_OUT := $(BUILD)/unit_mshr
MSHR_UNIT_BIN := $(MSHR_UNIT_OUT)/obj/Vrdl_mshr_tb
MSHR_PORTS := $(MSHR_UNIT_DIR)/tb_rdl_mshr_ports.svh
MSHR_RTL := \
	rtl/pkg/rdl_pkg.sv \
	rtl/mshr/rdl_mshr_pkg.sv \
	rtl/mshr/rdl_mshr_victim.sv \
	rtl/mshr/rdl_mshr_fill.sv \
	rtl/mshr/rdl_mshr_alloc.sv \
	rtl/mshr/rdl_mshr_line.sv \
	rtl/mshr/rdl_mshr.sv
MSHR_UNIT_SOURCES := $(MSHR_RTL) \
	rtl/coh/rdl_coh_resv.sv \
	rtl/coh/rdl_coh.sv \
	rtl/assert/rdl_mshr_checker.sv \
	rtl/assert/rdl_coh_checker.sv \
	$(MSHR_UNIT_DIR)/rdl_mshr_tb.sv

MSHR_SNOOP_BIN := $(MSHR_UNIT_OUT)/snoop_obj/Vrdl_mshr_snoop_tb
MSHR_SNOOP_SOURCES := $(MSHR_RTL) \
	rtl/assert/rdl_mshr_checker.sv \
	$(MSHR_UNIT_DIR)/rdl_mshr_snoop_tb.sv
MSHR_SNOOP_RUNS := snoop_victim:3 snoop_cancel:3 snoop_upgrade_same_cycle:3 snoop_upgrade_offered:3 \
	snoop_upgrade_stalled:3

# Case and seed pairs
MSHR_UNIT_RUNS := \
	single:11 single:12 merge:21 merge:22 full:31 full:32 dirty:41 dirty:42 \
	same_line3:101 same_line3:102 three_lines:111 three_lines:112 \
	all_dirty:51 all_dirty:52 all_dirty_one_set:61 all_dirty_one_set:62 \
	reset:71 reset:72 random_s1:81 random_s2:82 random_s3:83 random_s4:84 \
	victim_hold:91 victim_hold:92

.PHONY: test-unit-mshr

$(MSHR_UNIT_BIN): $(MSHR_UNIT_SOURCES) $(MSHR_PORTS) $(MSHR_UNIT_DIR)/rdl_mshr_waivers.vlt $(MSHR_UNIT_DIR)/unit.mk $(COVERAGE_STAMP)
	@mkdir -p $(MSHR_UNIT_OUT)
	@echo "unit mshr: building the testbench"
	verilator --binary --timing --assert -j 2 $(COVERAGE_VFLAGS) \
	  --x-assign unique --x-initial unique -I$(MSHR_UNIT_DIR) \
	  --top-module rdl_mshr_tb -Mdir $(MSHR_UNIT_OUT)/obj \
	  $(MSHR_UNIT_DIR)/rdl_mshr_waivers.vlt $(MSHR_UNIT_SOURCES) \
	  > $(MSHR_UNIT_OUT)/build.log 2>&1 || { cat $(MSHR_UNIT_OUT)/build.log; exit 1; }

$(MSHR_SNOOP_BIN): $(MSHR_SNOOP_SOURCES) $(MSHR_PORTS) $(MSHR_UNIT_DIR)/rdl_mshr_waivers.vlt $(MSHR_UNIT_DIR)/unit.mk $(COVERAGE_STAMP)
	@mkdir -p $(MSHR_UNIT_OUT)
	@echo "unit mshr: building the snoop testbench"
	verilator --binary --timing --assert -j 2 $(COVERAGE_VFLAGS) \
	  --x-assign unique --x-initial unique -I$(MSHR_UNIT_DIR) \
	  --top-module rdl_mshr_snoop_tb -Mdir $(MSHR_UNIT_OUT)/snoop_obj \
	  $(MSHR_UNIT_DIR)/rdl_mshr_waivers.vlt $(MSHR_SNOOP_SOURCES) \
	  > $(MSHR_UNIT_OUT)/snoop_build.log 2>&1 || { cat $(MSHR_UNIT_OUT)/snoop_build.log; exit 1; }

test-unit-mshr: $(MSHR_UNIT_BIN) $(MSHR_SNOOP_BIN)
	@mkdir -p $(MSHR_UNIT_OUT) && : > $(MSHR_UNIT_OUT)/results.txt
	@for run in $(MSHR_SNOOP_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; \
	  case " $(strip $(UNIT_TESTS)) " in "  "|*" mshr.$$name.seed$$seed "*) ;; *) continue ;; esac; \
	  log=$(MSHR_UNIT_OUT)/$$name.$$seed.log; \
	  echo "unit mshr: $$name, seed $$seed"; \
	  timeout 60 $(COVERAGE_RUN) $(MSHR_SNOOP_BIN) +case=$$name \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	  status=$$?; \
	  result=$$(grep "^TEST mshr\.$$name " $$log); \
	  if [ $$status -ne 0 ] || [ $$(grep -c "^TEST " $$log) -ne 1 ] || [ -z "$$result" ]; then \
	    echo "TEST mshr.$$name.seed$$seed FAIL exit status $$status or no single result line" \
	      >> $(MSHR_UNIT_OUT)/results.txt; \
	  else \
	    echo "$$result" | sed "s/^TEST mshr\.$$name /TEST mshr.$$name.seed$$seed /" >> $(MSHR_UNIT_OUT)/results.txt; \
	  fi; \
	  tail -n 1 $(MSHR_UNIT_OUT)/results.txt; \
	done
	@for run in $(MSHR_UNIT_RUNS); do \
	  name=$${run%%:*}; seed=$${run##*:}; \
	  case " $(strip $(UNIT_TESTS)) " in "  "|*" mshr.$$name.seed$$seed "*) ;; *) continue ;; esac; \
	  log=$(MSHR_UNIT_OUT)/$$name.$$seed.log; \
	  echo "unit mshr: $$name, seed $$seed"; \
	  timeout 60 $(COVERAGE_RUN) $(MSHR_UNIT_BIN) +TEST=$$name +SEED=$$seed \
	    +verilator+rand+reset+2 +verilator+seed+$$seed > $$log 2>&1; \
	  status=$$?; \
	  result=$$(grep "^TEST mshr\.$$name " $$log); \
	  if [ $$status -ne 0 ]; then \
	    echo "TEST mshr.$$name.seed$$seed FAIL exit status $$status" >> $(MSHR_UNIT_OUT)/results.txt; \
	    grep -m 3 -i "error\|assert" $$log; \
	  elif [ $$(grep -c "^TEST " $$log) -ne 1 ] || [ -z "$$result" ]; then \
	    echo "TEST mshr.$$name.seed$$seed FAIL no single result line" >> $(MSHR_UNIT_OUT)/results.txt; \
	  else \
	    echo "$$result" | sed "s/^TEST mshr\.$$name /TEST mshr.$$name.seed$$seed /" >> $(MSHR_UNIT_OUT)/results.txt; \
	  fi; \
	  tail -n 1 $(MSHR_UNIT_OUT)/results.txt; \
	done
	@if grep -q " FAIL" $(MSHR_UNIT_OUT)/results.txt; then \
	  echo "unit mshr: failed"; exit 1; \
	else \
	  echo "unit mshr: $$(grep -c ' PASS' $(MSHR_UNIT_OUT)/results.txt) runs passed"; \
	fi

# Simulator benches with the checkers bound
SIM_BENCHES += mshr mshr_snoop
SIM_TOP_mshr := rdl_mshr_tb
SIM_ARGS_mshr := +TEST=random_s1 +SEED=81
SIM_FILES_mshr := $(MSHR_UNIT_SOURCES)
SIM_TOP_mshr_snoop := rdl_mshr_snoop_tb
SIM_ARGS_mshr_snoop := +case=snoop_victim
SIM_FILES_mshr_snoop := $(MSHR_SNOOP_SOURCES)
