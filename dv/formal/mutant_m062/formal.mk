# Equivalence of LQ mutant m062, run from the repository root

BUILD ?= build
SBY ?= sby
PYTHON ?= python3

M062_FORMAL_DIR := $(BUILD)/formal_m062
M062_FORMAL_TIMEOUT ?= 1200

.PHONY: formal-mutant_m062

# Check that the row still names its line, then prove that nothing reads the order bit of
# entry 0 between reset and its first write
formal-mutant_m062:
	@if ! $(PYTHON) dv/mutants/run.py --stale --id m062 > /dev/null; then \
	  $(PYTHON) dv/mutants/run.py --stale --id m062; \
	  echo "TEST formal.mutant_m062 FAIL the line of m062 has changed"; exit 1; fi
	@SBY=$(SBY) dv/formal/prove.sh mutant_m062 dv/formal/mutant_m062/rdl_lq_m062.sby $(M062_FORMAL_DIR) $(M062_FORMAL_TIMEOUT)
