# Seed sweep of the top-level random tests, outside CI

SOAK_BIN ?= $(DV_BIN)
SOAK_DIR ?= $(BUILD)/soak_run
SOAK_FIRST ?= 1000
SOAK_COUNT ?= 200
SOAK_VARIANTS ?= plain randinit
SOAK_TESTS ?=
# A list of seeds, which takes the place of SOAK_FIRST and SOAK_COUNT
SOAK_SEEDS ?=
SOAK_TIMEOUT ?= 240

# The reset during a table clear starts on the sweep cycle its seed selects, and 64 seeds from an even
# one reach every cycle. They include 603, 607 and 608, on which the reset once missed the clear, and
# the list seeds 611 and 612.
SOAK_PREDICTED_SEEDS := $(shell seq 600 663)

.PHONY: soak soak-reset-predicted

# Sweep the harness over SOAK_COUNT seeds from SOAK_FIRST
soak: $(SOAK_BIN)
	@SOAK_FIRST=$(SOAK_FIRST) SOAK_COUNT=$(SOAK_COUNT) SOAK_SEEDS="$(SOAK_SEEDS)" SOAK_VARIANTS="$(SOAK_VARIANTS)" \
	  SOAK_JOBS=$(DV_JOBS) SOAK_TIMEOUT=$(SOAK_TIMEOUT) \
	  dv/scripts/soak.sh $(SOAK_BIN) $(SOAK_DIR) $(SOAK_TESTS)

# Sweep the predictor reset test over every cycle of the table clear
soak-reset-predicted: $(SOAK_BIN)
	@$(MAKE) --no-print-directory soak BUILD=$(BUILD) SOAK_TESTS=reset_predicted_mode \
	  SOAK_SEEDS="$(SOAK_PREDICTED_SEEDS)" SOAK_DIR=$(BUILD)/soak_reset_predicted
