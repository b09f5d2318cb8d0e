# Seed sweep of the top-level random tests, outside CI

SOAK_BIN ?= $(DV_BIN)
SOAK_DIR ?= $(BUILD)/soak_run
SOAK_FIRST ?= 1000
SOAK_COUNT ?= 200
SOAK_VARIANTS ?= plain randinit
SOAK_TESTS ?=
SOAK_TIMEOUT ?= 240

.PHONY: soak

# Sweep the harness over SOAK_COUNT seeds from SOAK_FIRST
soak: $(SOAK_BIN)
	@SOAK_FIRST=$(SOAK_FIRST) SOAK_COUNT=$(SOAK_COUNT) SOAK_VARIANTS="$(SOAK_VARIANTS)" \
	  SOAK_JOBS=$(DV_JOBS) SOAK_TIMEOUT=$(SOAK_TIMEOUT) \
	  dv/scripts/soak.sh $(SOAK_BIN) $(SOAK_DIR) $(SOAK_TESTS)
