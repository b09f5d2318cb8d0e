# MSHR proof, run from the repository root

BUILD ?= build
SBY ?= sby
PYTHON ?= python3

MSHR_FORMAL_DIR := $(BUILD)/formal_mshr
MSHR_FORMAL_SBY := dv/formal/mshr/rdl_mshr.sby
# The proof at depth 5 takes about 120 s of processor time. On a shared machine it was seen to
# get a ninth of a core (1,056 s of wall clock for the proof alone), so each task may take up to
# an hour of wall clock, and each solver is stopped after MSHR_FORMAL_CPU seconds of processor time.
MSHR_FORMAL_TIMEOUT ?= 3600
MSHR_FORMAL_CPU ?= 600
MSHR_FAULTS = $(shell $(PYTHON) dv/formal/mshr/plant_fault.py --list)

.PHONY: formal-mshr formal-mshr-cover-deep formal-mshr-faults

# Prove the four MSHR rules by k-induction, then reach the covers
formal-mshr:
	@ulimit -t $(MSHR_FORMAL_CPU); \
	SBY=$(SBY) dv/formal/prove.sh mshr $(MSHR_FORMAL_SBY) $(MSHR_FORMAL_DIR) $(MSHR_FORMAL_TIMEOUT)

# Reach a miss that waits for its own PutAck, which takes longer than the time limit allows
formal-mshr-cover-deep:
	@mkdir -p $(MSHR_FORMAL_DIR)
	@rm -rf $(MSHR_FORMAL_DIR)/rdl_mshr_cover_deep
	@log=$(MSHR_FORMAL_DIR)/cover_deep.log; \
	echo "formal: rdl_mshr cover_deep, log $$log"; \
	$(SBY) -f --prefix $(MSHR_FORMAL_DIR)/rdl_mshr $(MSHR_FORMAL_SBY) cover_deep > $$log 2>&1; \
	status=$$(cut -d' ' -f1 $(MSHR_FORMAL_DIR)/rdl_mshr_cover_deep/status 2>/dev/null); \
	grep -E "Unreached|summary: +(engine|reached|unreached)" $$log | sed 's/^.*\] //'; \
	if [ "$$status" = PASS ]; then \
	  echo "TEST formal.mshr_cover_deep PASS"; \
	else \
	  echo "TEST formal.mshr_cover_deep FAIL status $${status:-missing}, see $$log"; exit 1; \
	fi

# Plant each fault in a copy of its MSHR source file and require the proof to fail on it. A
# fault that the base case cannot reach in five cycles shows up as an induction failure.
formal-mshr-faults:
	@mkdir -p $(MSHR_FORMAL_DIR)/faults
	@failed=0; \
	for fault in $(MSHR_FAULTS); do \
	  dir=$(MSHR_FORMAL_DIR)/faults/$$fault; \
	  rm -rf $$dir; mkdir -p $$dir; \
	  source=$$($(PYTHON) dv/formal/mshr/plant_fault.py --file $$fault); \
	  copy=$$dir/$$(basename $$source); \
	  echo "formal: fault $$fault in $$source, work folder $$dir"; \
	  if ! $(PYTHON) dv/formal/mshr/plant_fault.py $$fault $$source $$copy; then \
	    echo "TEST formal.mshr_fault.$$fault FAIL fault could not be planted"; failed=1; continue; \
	  fi; \
	  sed "s|^$$source$$|$$copy|" $(MSHR_FORMAL_SBY) > $$dir/rdl_mshr.sby; \
	  timeout $(MSHR_FORMAL_TIMEOUT) $(SBY) -f --prefix $$dir/run $$dir/rdl_mshr.sby fault > $$dir/fault.log 2>&1; \
	  code=$$?; \
	  status=$$(cut -d' ' -f1 $$dir/run_fault/status 2>/dev/null); \
	  grep -E "failed assertion|summary: engine" $$dir/fault.log | sed 's/^.*\] //'; \
	  if [ $$code -eq 124 ]; then \
	    echo "TEST formal.mshr_fault.$$fault FAIL timed out without a counterexample"; failed=1; \
	  elif [ "$$status" = FAIL ] && grep -q "returned FAIL for basecase" $$dir/fault.log; then \
	    echo "TEST formal.mshr_fault.$$fault PASS counterexample from reset"; \
	  elif [ "$$status" = UNKNOWN ] && grep -q "returned FAIL for induction" $$dir/fault.log; then \
	    echo "TEST formal.mshr_fault.$$fault PASS induction no longer closes"; \
	  else \
	    echo "TEST formal.mshr_fault.$$fault FAIL status $${status:-missing}, see $$dir/fault.log"; failed=1; \
	  fi; \
	done; \
	[ $$failed -eq 0 ]
