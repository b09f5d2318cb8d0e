# Retire check proof, run from the repository root

BUILD ?= build
SBY ?= sby

RCHK_FORMAL_DIR := $(BUILD)/formal_rchk
RCHK_FORMAL_TIMEOUT ?= 1200

.PHONY: formal-rchk

# Prove the check at 4 entries and 2-bit lanes by k-induction, then reach its covers
formal-rchk:
	@SBY=$(SBY) dv/formal/prove.sh rchk dv/formal/rchk/rdl_rchk.sby $(RCHK_FORMAL_DIR) $(RCHK_FORMAL_TIMEOUT)
