# Load queue proof at four entries, run from the repository root

BUILD ?= build
SBY ?= sby
PYTHON ?= python3

LQ_FORMAL_DIR := $(BUILD)/formal_lq
LQ_FORMAL_SBY := dv/formal/lq/rdl_lq.sby
LQ_FORMAL_TIMEOUT ?= 1200

.PHONY: formal-lq

# Prove the queue rules by k-induction, then reach the covers
formal-lq:
	@SBY=$(SBY) dv/formal/prove.sh lq $(LQ_FORMAL_SBY) $(LQ_FORMAL_DIR) $(LQ_FORMAL_TIMEOUT)

.PHONY: formal-lq-faults

# Plant each fault in a copy of the source and require the proof to fail on it
formal-lq-faults:
	@SBY=$(SBY) PYTHON=$(PYTHON) dv/formal/faults.sh lq $(LQ_FORMAL_SBY) $(LQ_FORMAL_DIR) $(LQ_FORMAL_TIMEOUT) dv/formal/lq/faults.tsv
