# Store buffer drain order proof at two entries, run from the repository root

BUILD ?= build
SBY ?= sby
PYTHON ?= python3

SB_FORMAL_DIR := $(BUILD)/formal_sb
SB_FORMAL_SBY := dv/formal/sb/rdl_sb.sby
SB_FORMAL_TIMEOUT ?= 1800

.PHONY: formal-sb formal-sb-faults

# Write a copy of the package with a two-entry store buffer, then point the proof at it
# The shipped package has no switch for the store buffer depth, so the proof reads a copy.
$(SB_FORMAL_DIR)/rdl_sb.sby: rtl/pkg/rdl_pkg.sv $(SB_FORMAL_SBY) dv/formal/sb/formal.mk
	@mkdir -p $(SB_FORMAL_DIR)
	@sed -e 's/^  localparam int unsigned SB_DEPTH = 4;$$/  localparam int unsigned SB_DEPTH = 2;/' \
	  -e 's/^  localparam int unsigned SB_INDEX_WIDTH = 2;$$/  localparam int unsigned SB_INDEX_WIDTH = 1;/' \
	  rtl/pkg/rdl_pkg.sv > $(SB_FORMAL_DIR)/rdl_pkg.sv
	@if [ $$(grep -cE 'SB_DEPTH = 2;|SB_INDEX_WIDTH = 1;' $(SB_FORMAL_DIR)/rdl_pkg.sv) -ne 2 ]; then \
	  echo "TEST formal.sb FAIL the store buffer depth of rdl_pkg.sv could not be set to 2"; exit 1; fi
	@sed "s|^build/formal_sb/|$(SB_FORMAL_DIR)/|" $(SB_FORMAL_SBY) > $@

# Prove drain order by k-induction, then reach the covers
formal-sb: $(SB_FORMAL_DIR)/rdl_sb.sby
	@SBY=$(SBY) dv/formal/prove.sh sb $(SB_FORMAL_DIR)/rdl_sb.sby $(SB_FORMAL_DIR) $(SB_FORMAL_TIMEOUT)

# Plant each fault in a copy of the source and require the proof to fail on it
formal-sb-faults: $(SB_FORMAL_DIR)/rdl_sb.sby
	@SBY=$(SBY) PYTHON=$(PYTHON) dv/formal/faults.sh sb $(SB_FORMAL_DIR)/rdl_sb.sby $(SB_FORMAL_DIR) $(SB_FORMAL_TIMEOUT) dv/formal/sb/faults.tsv
