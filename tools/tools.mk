# Tool commands for elaboration checks and synthesis

GATESYN ?= gatesyn
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
MACRO_MODELS := $(sort $(wildcard rtl/models/*.sv))
ELAB_LOG := $(BUILD)/logs/elab.txt

# Read the whole design as synthesis does
elab:
	@mkdir -p $(BUILD)/logs
	@echo "elab: reading $(RTL_F) for latches, loops and drivers"
	@if $(GATESYN) lint --top $(TOP) --rules chip --no-latches --portable \
	    $(addprefix --ours ,$(MACRO_MODELS)) -f $(RTL_F) > $(ELAB_LOG) 2>&1; \
	  then cat $(ELAB_LOG); echo "TEST elab.design PASS"; \
	  else cat $(ELAB_LOG); echo "TEST elab.design FAIL design refused"; exit 1; fi
