# Tool commands for elaboration, synthesis, equivalence and layout

GATESYN ?= gatesyn
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_MODELS := $(sort $(wildcard rtl/models/*.sv))
ELAB_LOG := $(BUILD)/logs/elab.txt
ELAB_WAIVERS := tools/elab_waivers.txt

# Read the whole design as synthesis does, then match every warning to a waiver
elab:
	@mkdir -p $(BUILD)/logs
	@echo "elab: reading $(RTL_F) for latches, loops and drivers"
	@if $(GATESYN) lint --top $(TOP) --rules chip --no-latches --portable \
	    $(addprefix --ours ,$(MACRO_MODELS)) -f $(RTL_F) > $(ELAB_LOG) 2>&1; \
	  then cat $(ELAB_LOG); echo "TEST elab.design PASS"; \
	  else cat $(ELAB_LOG); echo "TEST elab.design FAIL design refused"; exit 1; fi
	@$(PYTHON) tools/elab_check.py $(ELAB_LOG) $(ELAB_WAIVERS)

.PHONY: equiv equiv-routed pnr pnr-check gates-sim gates-reset

# Synthesis at the slow corner, macros as library cells
SYNTH_DIR := $(BUILD)/synth
SYNTH_SDC := syn/rdl_top.sdc syn/rdl_top_synth.sdc
SYNTH_THREADS ?= 2
SYNTH_KEEP ?= ports
SYNTH_UNITS := rdl_lq rdl_sq rdl_sb rdl_agu rdl_tlb rdl_dc rdl_mshr rdl_coh rdl_top_csr rdl_mdp rdl_rchk
SYNTH_CELL_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz)
SYNTH_MACRO_LIBS := $(addprefix $(ASAP7_LIB_DIR)/, \
  fakeram_256x64.lib \
  fakeram7_64x28.lib \
  fakeregfile_64x64.lib \
  fakeregfile_32x46.lib)
SYNTH_REPORTS := results.txt area.txt cells.txt paths.txt paths_end.txt estimate.txt registers.tsv \
  flops.tsv worst_paths.tsv summary.txt rdl_top.v synth.log sources.sha256

# Synthesize rdl_top and summarize the reports
synth:
	@mkdir -p $(SYNTH_DIR)
	@rm -rf $(addprefix $(SYNTH_DIR)/,$(SYNTH_REPORTS) stages)
	@echo "synth: $(TOP) from $(RTL_F) at the slow corner, constraints $(SYNTH_SDC), units kept as $(SYNTH_KEEP)"
	@sha256sum $(RTL_F) $$(grep -v -e '^[[:space:]]*$$' -e '^[[:space:]]*[-+#/]' $(RTL_F)) $(SYNTH_SDC) > $(SYNTH_DIR)/sources.sha256
	@if $(GATESYN) tools/synth.tcl $(TOP) $(RTL_F) "$(SYNTH_SDC)" $(SYNTH_DIR) $(SYNTH_THREADS) \
	    "$(SYNTH_UNITS)" "$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" $(SYNTH_KEEP) > $(SYNTH_DIR)/synth.log 2>&1; \
	  then grep -E '^synth:|\[FLOW-04[0-2]\]|\[PROOF-001\]' $(SYNTH_DIR)/synth.log; \
	  else tail -n 40 $(SYNTH_DIR)/synth.log; echo "TEST synth.run FAIL synthesis stopped, see $(SYNTH_DIR)/synth.log"; exit 1; fi
	@$(PYTHON) tools/synth_report.py $(SYNTH_DIR) --log $(SYNTH_DIR)/synth.log

# Layout by the stock flow, on the synthesis netlist
LAYPNR ?= $(shell command -v laypnr)
PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := syn/config.mk
PNR_TARGET ?= finish
PNR_CORES ?= 2
PNR_REPORTS = $(PNR_DIR)/reports/asap7/$(TOP)/base
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(TOP)/base
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) WORK_HOME=$(abspath $(PNR_DIR)) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
  SYNTH_NETLIST_FILES=$(abspath $(SYNTH_DIR)/rdl_top.v)

# Place and route rdl_top up to PNR_TARGET (finish, or a stage such as grt)
pnr:
	@if [ ! -f $(SYNTH_DIR)/rdl_top.v ]; then echo "TEST pnr.run FAIL no netlist, run make synth first"; exit 1; fi
	@mkdir -p $(PNR_DIR)
	@echo "pnr: $(TOP) to $(PNR_TARGET) in $(PNR_DIR), log $(PNR_DIR)/pnr.log"
	@if $(PNR_FLOW) $(PNR_TARGET) > $(PNR_DIR)/pnr.log 2>&1; \
	  then echo "TEST pnr.run PASS"; \
	  else tail -n 40 $(PNR_DIR)/pnr.log; echo "TEST pnr.run FAIL layout stopped, see $(PNR_DIR)/pnr.log"; exit 1; fi
	@$(PYTHON) tools/pnr_report.py $(PNR_DIR) $(TOP)
	@if [ "$(PNR_TARGET)" = finish ]; then $(MAKE) --no-print-directory pnr-check; fi

# Time each corner of the finished layout and look for unrouted nets
pnr-check:
	@if [ ! -f $(PNR_RESULTS)/6_final.odb ] || [ ! -f $(PNR_RESULTS)/6_final.spef ]; then \
	  echo "TEST pnr.corners FAIL no finished layout with parasitics"; \
	  echo "TEST pnr.reset_release FAIL no finished layout with parasitics"; \
	  echo "TEST pnr.nets FAIL no finished layout"; exit 1; fi
	@echo "pnr-check: corners, reset release and nets of $(PNR_RESULTS)/6_final.odb, log $(PNR_DIR)/check.log"
	@if $(PNR_FLOW) run RUN_SCRIPT=$(abspath tools/pnr_check.tcl) RUN_LOG_NAME_STEM=pnr_check > $(PNR_DIR)/check.log 2>&1; \
	  then grep -E '^(pnr:|TEST )' $(PNR_DIR)/check.log; \
	  else tail -n 20 $(PNR_DIR)/check.log; echo "TEST pnr.corners FAIL check stopped, see $(PNR_DIR)/check.log"; exit 1; fi
	@status=0; for name in corners reset_release nets; do \
	  if ! grep -q "^TEST pnr\.$$name PASS$$" $(PNR_DIR)/check.log; then status=1; \
	    grep -q "^TEST pnr\.$$name " $(PNR_DIR)/check.log || echo "TEST pnr.$$name FAIL no result line"; fi; \
	done; exit $$status

# Equivalence of the synthesis netlist and the RTL
EQCHECK ?= eqcheck
EQ_DIR := $(SYNTH_DIR)/eq
# The proof took about 14 minutes of wall clock on a shared machine under a load of 20, so the
# limit leaves room over that.
EQ_WALL ?= 1800

# Write the reference from the RTL into $(1)/in, for result $(2) and progress label $(3)
define eq_reference
@echo "$(3): writing the reference from $(RTL_F)"
@if ! $(GATESYN) ref --top $(TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) --hierarchical \
    -o $(1)/in/ref.v --findings $(1)/in/findings.txt -f $(RTL_F) > $(1)/ref.log 2>&1; \
  then tail -n 20 $(1)/ref.log; echo "TEST $(2) FAIL reference refused"; exit 1; fi
@if ! sha256sum --check --quiet $(SYNTH_DIR)/sources.sha256; then \
  echo "TEST $(2) FAIL the sources changed while the reference was written"; exit 1; fi
endef

# Write the job and prove $(1)/in/net.v, copied from $(4), within $(5) seconds
define eq_prove
@$(PYTHON) tools/eq_job.py --findings $(1)/in/findings.txt --top $(TOP) --clock clk_i --reset rst_ni \
  --wall $(5) --threads $(SYNTH_THREADS) $(addprefix --lib ,$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)) \
  --output $(1)/job.yaml
@echo "$(3): proving $(4), at most $(5) s"
@cd $(1) && start=$$(date +%s); \
  if $(EQCHECK) --config job.yaml > run.txt 2>&1; \
  then grep "Verdict" run.txt; echo "$(3): took $$(( $$(date +%s) - start )) s"; echo "TEST $(2) PASS"; \
  else status=$$?; tail -n 5 run.txt; echo "$(3): took $$(( $$(date +%s) - start )) s"; \
    echo "TEST $(2) FAIL exit $$status, see $(1)/run.txt"; exit 1; fi
endef

# Prove the netlist of make synth against a reference read from the RTL
equiv:
	@if [ ! -f $(SYNTH_DIR)/rdl_top.v ] || [ ! -d $(SYNTH_DIR)/stages ]; then \
	  echo "TEST eq.netlist FAIL no netlist or stages, run make synth first"; exit 1; fi
	@if ! sha256sum --check --quiet $(SYNTH_DIR)/sources.sha256; then \
	  echo "TEST eq.netlist FAIL the sources changed since make synth"; exit 1; fi
	@rm -rf $(EQ_DIR)
	@mkdir -p $(EQ_DIR)/in
	$(call eq_reference,$(EQ_DIR),eq.netlist,equiv)
	@cp $(SYNTH_DIR)/rdl_top.v $(EQ_DIR)/in/net.v
	@cp -r $(SYNTH_DIR)/stages $(EQ_DIR)/in/stages
	$(call eq_prove,$(EQ_DIR),eq.netlist,equiv,$(SYNTH_DIR)/rdl_top.v,$(EQ_WALL))

# Equivalence of the routed netlist and the RTL
EQ_ROUTED_DIR ?= $(PNR_DIR)/eq
EQ_ROUTED_RESULTS = $(PNR_DIR)/results/asap7/$(TOP)/base
EQ_ROUTED_NETLIST ?= $(EQ_ROUTED_RESULTS)/6_final.v
EQ_ROUTED_INPUT = $(EQ_ROUTED_RESULTS)/1_2_yosys.v
EQ_ROUTED_WALL ?= 1800
# The flow already writes 6_final.v without physical-only cells. These patterns
# drop any that a changed flow leaves in, because the libraries give them no function.
EQ_PHYSICAL_CELLS := FILLER* DECAP* TAPCELL*

# Prove the netlist of make pnr against a reference read from the RTL
equiv-routed:
	@if [ ! -f $(EQ_ROUTED_NETLIST) ] || [ ! -f $(EQ_ROUTED_INPUT) ]; then \
	  echo "TEST eq.routed FAIL no routed netlist, run make pnr first"; exit 1; fi
	@if [ ! -f $(SYNTH_DIR)/rdl_top.v ] || [ ! -d $(SYNTH_DIR)/stages ]; then \
	  echo "TEST eq.routed FAIL no netlist or stages, run make synth first"; exit 1; fi
	@if ! cmp -s $(EQ_ROUTED_INPUT) $(SYNTH_DIR)/rdl_top.v; then \
	  echo "TEST eq.routed FAIL the layout was made from another netlist than that of make synth"; exit 1; fi
	@if [ $(EQ_ROUTED_NETLIST) -ot $(EQ_ROUTED_INPUT) ]; then \
	  echo "TEST eq.routed FAIL the routed netlist is older than the netlist the layout read"; exit 1; fi
	@if ! sha256sum --check --quiet $(SYNTH_DIR)/sources.sha256; then \
	  echo "TEST eq.routed FAIL the sources changed since the netlist of the layout was made"; exit 1; fi
	@rm -rf $(EQ_ROUTED_DIR)
	@mkdir -p $(EQ_ROUTED_DIR)/in
	$(call eq_reference,$(EQ_ROUTED_DIR),eq.routed,equiv-routed)
	@if ! $(PYTHON) tools/routed_netlist.py $(EQ_ROUTED_NETLIST) $(addprefix --drop ,$(EQ_PHYSICAL_CELLS)) \
	    --output $(EQ_ROUTED_DIR)/in/net.v; then \
	  echo "TEST eq.routed FAIL the routed netlist could not be prepared"; exit 1; fi
	@cp -r $(SYNTH_DIR)/stages $(EQ_ROUTED_DIR)/in/stages
	$(call eq_prove,$(EQ_ROUTED_DIR),eq.routed,equiv-routed,$(EQ_ROUTED_NETLIST),$(EQ_ROUTED_WALL))

# Netlist simulation with the platform's cell models and the SRAM models of rtl/models
POPPY ?= poppy
ASAP7_CELL_MODEL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CELL_MODELS := $(addprefix $(ASAP7_CELL_MODEL_DIR)/, \
  asap7sc7p5t_AO_RVT_TT_201020.v \
  asap7sc7p5t_INVBUF_RVT_TT_201020.v \
  asap7sc7p5t_OA_RVT_TT_201020.v \
  asap7sc7p5t_SEQ_RVT_TT_220101.v \
  asap7sc7p5t_SIMPLE_RVT_TT_201020.v)
GATES_NETLIST := $(SYNTH_DIR)/rdl_top.v
GATES_DIR := $(BUILD)/netlist
GATES_BIN := $(GATES_DIR)/obj/rdl_tb
GATES_TESTS ?= rand_small
GATES_TEST_LIST := dv/tests/top_tests.txt
GATES_TIMEOUT ?= 600
GATES_HARNESS := $(wildcard dv/harness/*.cpp) $(wildcard dv/harness/*.h)
GATES_RESET_TB := rtl/pkg/rdl_pkg.sv dv/netlist/rdl_top_reset_tb.sv
GATES_RESET_TIMEOUT ?= 300

# Verilator 5.052 took 12 minutes to write 380 MB of C++ for the netlist, which then
# had not compiled after 10 more, so the harness is built by Poppy's Verilator front end.
GATES_VERILATE ?= $(POPPY) verilate
GATES_VFLAGS := --cc --exe --build -Wno-fatal -Wno-lint -Wno-style -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
  --no-timing --x-assign unique --x-initial unique --top-module $(TOP) -j $(SYNTH_THREADS) \
  -Mdir $(GATES_DIR)/obj -o rdl_tb -CFLAGS "-O2 -std=c++17 -DVL_USER_STOP -I$(abspath dv/harness)"

# Say which sources the netlist came from, and whether the tree still holds them
GATES_SOURCES = \
  echo "gates: netlist $(GATES_NETLIST), sources digest $$(sha256sum < $(SYNTH_DIR)/sources.sha256 | cut -c1-16)"; \
  cp $(SYNTH_DIR)/sources.sha256 $(GATES_DIR)/sources.sha256; \
  if sha256sum --check --quiet $(SYNTH_DIR)/sources.sha256 > /dev/null 2>&1; \
  then echo "gates: the tree still holds the sources of the netlist"; \
  else echo "gates: note, the tree changed after make synth, so the result holds for the netlist only"; fi

$(GATES_BIN): $(GATES_NETLIST) $(GATES_HARNESS) $(MACRO_MODELS) tools/tools.mk
	@mkdir -p $(GATES_DIR)
	@echo "gates-sim: building the harness on $(GATES_NETLIST), log $(GATES_DIR)/build.log"
	@rm -rf $(GATES_DIR)/obj
	@if ! $(GATES_VERILATE) $(GATES_VFLAGS) $(GATES_NETLIST) $(GATES_CELL_MODELS) $(MACRO_MODELS) \
	    $(abspath $(filter %.cpp,$(GATES_HARNESS))) > $(GATES_DIR)/build.log 2>&1; then \
	  tail -n 20 $(GATES_DIR)/build.log; echo "TEST gates.build FAIL harness did not build on the netlist"; exit 1; fi

# Run top-level tests of the harness on the synthesis netlist
gates-sim:
	@if [ ! -f $(GATES_NETLIST) ] || [ ! -f $(SYNTH_DIR)/sources.sha256 ]; then \
	  echo "TEST gates.build FAIL no netlist or source list, run make synth first"; exit 1; fi
	@mkdir -p $(GATES_DIR)/logs
	@$(GATES_SOURCES)
	@$(MAKE) --no-print-directory $(GATES_BIN)
	@status=0; for name in $(GATES_TESTS); do \
	  line=$$(grep -E "^$$name[[:space:]]" $(GATES_TEST_LIST)); \
	  if [ -z "$$line" ]; then echo "TEST gates.$$name FAIL not listed in $(GATES_TEST_LIST)"; status=1; continue; fi; \
	  set -- $$line; test=$$2; seed=$$3; shift 3; \
	  log=$(GATES_DIR)/logs/$$name.log; \
	  echo "gates-sim: $$name, test $$test, seed $$seed, log $$log"; \
	  start=$$(date +%s); \
	  timeout $(GATES_TIMEOUT) $(GATES_BIN) $$test --seed $$seed --as $$name "$$@" > $$log 2>&1; \
	  rc=$$?; \
	  grep -E "^\[$$test\] (cycle|seen|[0-9]+ written)" $$log; \
	  if grep -q "^TEST top\.$$name PASS$$" $$log && [ $$rc -eq 0 ]; then result="PASS"; \
	  elif grep -q "^TEST top\.$$name FAIL" $$log; then result="FAIL $$(grep "^TEST top\.$$name FAIL" $$log | cut -d' ' -f4-)"; \
	  elif [ $$rc -eq 124 ]; then result="FAIL time-out after $(GATES_TIMEOUT) s"; \
	  else result="FAIL no result line, exit status $$rc"; fi; \
	  echo "gates-sim: $$name took $$(( $$(date +%s) - start )) s"; \
	  echo "TEST gates.$$name $$result"; \
	  case "$$result" in PASS) ;; *) status=1 ;; esac; \
	done; exit $$status

# Leave reset from an unknown state and check the control outputs
gates-reset:
	@if [ ! -f $(GATES_NETLIST) ] || [ ! -f $(SYNTH_DIR)/sources.sha256 ]; then \
	  echo "TEST gates.reset_known FAIL no netlist or source list, run make synth first"; exit 1; fi
	@mkdir -p $(GATES_DIR)
	@$(GATES_SOURCES)
	@echo "gates-reset: $(TOP) netlist from x, four states, log $(GATES_DIR)/reset.log"
	@timeout $(GATES_RESET_TIMEOUT) $(POPPY) sim --top rdl_top_reset_tb -nospecify --seed 1 \
	  $(GATES_RESET_TB) $(GATES_NETLIST) $(GATES_CELL_MODELS) $(MACRO_MODELS) > $(GATES_DIR)/reset.log 2>&1; \
	  rc=$$?; grep -v "^TEST " $(GATES_DIR)/reset.log | tail -n 30; \
	  if grep -q "^TEST gates\.reset_known PASS$$" $(GATES_DIR)/reset.log && [ $$rc -eq 0 ]; then echo "TEST gates.reset_known PASS"; \
	  elif grep -q "^TEST gates\.reset_known FAIL" $(GATES_DIR)/reset.log; then grep "^TEST gates\.reset_known FAIL" $(GATES_DIR)/reset.log; exit 1; \
	  else echo "TEST gates.reset_known FAIL no result line, exit status $$rc"; exit 1; fi
	@echo "gates-reset: the same run with reset held high must fail, log $(GATES_DIR)/no_reset.log"
	@timeout $(GATES_RESET_TIMEOUT) $(POPPY) sim --top rdl_top_reset_tb -nospecify --seed 1 +skip_reset \
	  $(GATES_RESET_TB) $(GATES_NETLIST) $(GATES_CELL_MODELS) $(MACRO_MODELS) > $(GATES_DIR)/no_reset.log 2>&1; \
	  rc=$$?; \
	  if grep -q "^TEST gates\.reset_known FAIL" $(GATES_DIR)/no_reset.log; then echo "TEST gates.reset_unknown_seen PASS"; \
	  elif grep -q "^TEST gates\.reset_known PASS" $(GATES_DIR)/no_reset.log; then echo "TEST gates.reset_unknown_seen FAIL the check passed without reset"; exit 1; \
	  else echo "TEST gates.reset_unknown_seen FAIL no result line, exit status $$rc"; exit 1; fi

# Equivalence of the RTL and an earlier revision of it
# The netlist of the tree, with the modules of EQ_REV_BOXES as black boxes, is proved against a
# reference written from the files of EQ_REV, so a change of structure is shown to keep behaviour.
EQ_REV ?= main
EQ_REV_TOP ?= $(TOP)
EQ_REV_BOXES ?=
EQ_REV_DIR := $(BUILD)/eq_rev
EQ_REV_WALL ?= 900

.PHONY: equiv-rev
equiv-rev:
	@rm -rf $(EQ_REV_DIR)
	@mkdir -p $(EQ_REV_DIR)/in $(EQ_REV_DIR)/rev
	@echo "equiv-rev: $(EQ_REV_TOP) of the tree against $(EQ_REV), black boxes: $(or $(EQ_REV_BOXES),none)"
	@git archive $(EQ_REV) rtl | tar -x -C $(EQ_REV_DIR)/rev
	@if ! (cd $(EQ_REV_DIR)/rev && $(GATESYN) ref --top $(EQ_REV_TOP) $(addprefix --blackbox ,$(EQ_REV_BOXES)) \
	    -o ../in/ref.v --findings ../in/findings.txt -f $(RTL_F) $(MACRO_MODELS)) > $(EQ_REV_DIR)/ref.log 2>&1; \
	  then tail -n 20 $(EQ_REV_DIR)/ref.log; echo "TEST eq.revision FAIL reference refused"; exit 1; fi
	@echo "equiv-rev: synthesizing the tree, log $(EQ_REV_DIR)/synth.log"
	@if ! $(GATESYN) --top $(EQ_REV_TOP) $(addprefix --lib ,$(SYNTH_CELL_LIBS)) $(addprefix --blackbox ,$(EQ_REV_BOXES)) \
	    --same-polarity --threads $(SYNTH_THREADS) --stages $(EQ_REV_DIR)/in/stages -o $(EQ_REV_DIR)/in/net.v \
	    -f $(RTL_F) $(MACRO_MODELS) > $(EQ_REV_DIR)/synth.log 2>&1; \
	  then tail -n 20 $(EQ_REV_DIR)/synth.log; echo "TEST eq.revision FAIL synthesis stopped"; exit 1; fi
	@$(PYTHON) tools/eq_job.py --findings $(EQ_REV_DIR)/in/findings.txt --top $(EQ_REV_TOP) --clock clk_i --reset rst_ni \
	  --wall $(EQ_REV_WALL) --threads $(SYNTH_THREADS) $(addprefix --lib ,$(SYNTH_CELL_LIBS)) \
	  --output $(EQ_REV_DIR)/job.yaml
	@echo "equiv-rev: proving, at most $(EQ_REV_WALL) s"
	@cd $(EQ_REV_DIR) && if $(EQCHECK) --config job.yaml > run.txt 2>&1; \
	  then grep "Verdict" run.txt; echo "TEST eq.revision PASS"; \
	  else status=$$?; tail -n 5 run.txt; echo "TEST eq.revision FAIL exit $$status, see $(EQ_REV_DIR)/run.txt"; exit 1; fi
include tools/sim.mk
