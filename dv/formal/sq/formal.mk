# Store queue proof at four entries, run from the repository root

BUILD ?= build
SBY ?= sby
PYTHON ?= python3

SQ_FORMAL_DIR := $(BUILD)/formal_sq
SQ_FORMAL_SBY := dv/formal/sq/rdl_sq.sby
SQ_FORMAL_TIMEOUT ?= 2400

.PHONY: formal-sq

# Prove the queue rules by k-induction, then reach the covers
formal-sq:
	@SBY=$(SBY) dv/formal/prove.sh sq $(SQ_FORMAL_SBY) $(SQ_FORMAL_DIR) $(SQ_FORMAL_TIMEOUT)

.PHONY: formal-sq-faults

# Plant each fault in a copy of the source and require the proof to fail on it
formal-sq-faults:
	@SBY=$(SBY) PYTHON=$(PYTHON) dv/formal/faults.sh sq $(SQ_FORMAL_SBY) $(SQ_FORMAL_DIR) $(SQ_FORMAL_TIMEOUT) dv/formal/sq/faults.tsv
