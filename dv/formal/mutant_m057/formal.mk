# Equivalence of AGU mutant m057, run from the repository root

BUILD ?= build
SBY ?= sby
PYTHON ?= python3

M057_FORMAL_DIR := $(BUILD)/formal_m057
M057_FORMAL_TIMEOUT ?= 1200

.PHONY: formal-mutant_m057

# Check that the row still names its line, then prove that both parts of a split access merge
# with the same order bit, where the row's AND and OR agree
formal-mutant_m057:
	@if ! $(PYTHON) dv/mutants/run.py --stale --id m057 > /dev/null; then \
	  $(PYTHON) dv/mutants/run.py --stale --id m057; \
	  echo "TEST formal.mutant_m057 FAIL the line of m057 has changed"; exit 1; fi
	@SBY=$(SBY) dv/formal/prove.sh mutant_m057 dv/formal/mutant_m057/rdl_agu_m057.sby $(M057_FORMAL_DIR) $(M057_FORMAL_TIMEOUT)
