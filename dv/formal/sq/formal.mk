# Store queue proof at four entries, run from the repository root

BUILD ?= build
SBY ?= sby
PYTHON ?= python3

SQ_FORMAL_DIR := $(BUILD)/formal_sq
SQ_FORMAL_SBY := dv/formal/sq/rdl_sq.sby
SQ_FORMAL_TIMEOUT ?= 300

.PHONY: formal-sq

# Prove the queue rules by k-induction, then reach the covers
formal-sq:
	@SBY=$(SBY) dv/formal/prove.sh sq $(SQ_FORMAL_SBY) $(SQ_FORMAL_DIR) $(SQ_FORMAL_TIMEOUT)

SQ_FAULTS = $(shell $(PYTHON) dv/formal/sq/plant_fault.py --list)

.PHONY: formal-sq-faults

# Plant each fault in a copy of the source and require the proof to fail on it
formal-sq-faults:
	@mkdir -p $(SQ_FORMAL_DIR)/faults
	@failed=0; \
	for fault in $(SQ_FAULTS); do \
	  dir=$(SQ_FORMAL_DIR)/faults/$$fault; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  echo "formal: fault $$fault, work folder $$dir"; \
	  source=$$($(PYTHON) dv/formal/sq/plant_fault.py $$fault $$dir | sed -n 's/^source //p'); \
	  if [ -z "$$source" ]; then \
	    echo "TEST formal.sq_fault.$$fault FAIL fault could not be planted"; failed=1; continue; \
	  fi; \
	  sed "s|^$$source$$|$$dir/$$(basename $$source)|" $(SQ_FORMAL_SBY) > $$dir/rdl_sq.sby; \
	  timeout $(SQ_FORMAL_TIMEOUT) $(SBY) -f --prefix $$dir/run $$dir/rdl_sq.sby prove > $$dir/fault.log 2>&1; \
	  code=$$?; \
	  status=$$(cut -d' ' -f1 $$dir/run_prove/status 2>/dev/null); \
	  grep -E "failed assertion|summary: engine" $$dir/fault.log | sed 's/^.*\] //'; \
	  if [ $$code -eq 124 ]; then \
	    echo "TEST formal.sq_fault.$$fault FAIL timed out without a counterexample"; failed=1; \
	  elif [ "$$status" = FAIL ] && grep -q "returned FAIL for basecase" $$dir/fault.log; then \
	    echo "TEST formal.sq_fault.$$fault PASS counterexample from reset"; \
	  elif [ "$$status" = UNKNOWN ] && grep -q "returned FAIL for induction" $$dir/fault.log; then \
	    echo "TEST formal.sq_fault.$$fault PASS induction no longer closes"; \
	  else \
	    echo "TEST formal.sq_fault.$$fault FAIL status $${status:-missing}, see $$dir/fault.log"; failed=1; \
	  fi; \
	done; \
	[ $$failed -eq 0 ]
