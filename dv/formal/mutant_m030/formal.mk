# Equivalence of MSHR mutant m030, run from the repository root

BUILD ?= build
SBY ?= sby
PYTHON ?= python3

M030_FORMAL_DIR := $(BUILD)/formal_m030
M030_FORMAL_TIMEOUT ?= 1200

.PHONY: formal-mutant_m030

# Refute equivalence at the free ports, then prove it under the reset rule of the cache
formal-mutant_m030:
	@mkdir -p $(M030_FORMAL_DIR)
	@rm -rf $(M030_FORMAL_DIR)/m030_ports $(M030_FORMAL_DIR)/m030_context
	@reason=""; \
	echo "formal: writing the m030 copy of rdl_mshr into $(M030_FORMAL_DIR)"; \
	if ! $(PYTHON) dv/formal/mutant_m030/make_copy.py m030 $(M030_FORMAL_DIR)/rdl_mshr_m030.sv; then \
	  echo "TEST formal.mutant_m030 FAIL mutated copy could not be written"; exit 1; \
	fi; \
	sed "s|^build/formal_m030/rdl_mshr_m030.sv$$|$(M030_FORMAL_DIR)/rdl_mshr_m030.sv|" \
	  dv/formal/mutant_m030/rdl_mshr_m030.sby > $(M030_FORMAL_DIR)/rdl_mshr_m030.sby; \
	for task in ports context; do \
	  log=$(M030_FORMAL_DIR)/$$task.log; \
	  echo "formal: m030 miter $$task, log $$log"; \
	  timeout $(M030_FORMAL_TIMEOUT) $(SBY) -f --prefix $(M030_FORMAL_DIR)/m030 $(M030_FORMAL_DIR)/rdl_mshr_m030.sby $$task > $$log 2>&1; \
	  code=$$?; \
	  status=$$(cut -d' ' -f1 $(M030_FORMAL_DIR)/m030_$$task/status 2>/dev/null); \
	  grep -E "Assert failed|summary: +(engine|successful|failed|counterexample)" $$log | sed 's/^.*\] //'; \
	  if [ $$code -eq 124 ]; then \
	    reason="$$task timed out after $(M030_FORMAL_TIMEOUT) s, see $$log"; break; \
	  fi; \
	  if [ $$task = ports ]; then \
	    if [ "$$status" != FAIL ] || ! grep -q "counterexample trace" $$log; then \
	      reason="ports status $${status:-missing}, the known counterexample was not found, see $$log"; break; \
	    fi; \
	    echo "formal: m030 differs at the free ports, trace $(M030_FORMAL_DIR)/m030_ports/engine_0/trace.vcd"; \
	  else \
	    if [ "$$status" != PASS ] || ! grep -q "successful proof by k-induction" $$log; then \
	      reason="context status $${status:-missing}, see $$log"; break; \
	    fi; \
	    echo "formal: m030 is equivalent when no upgrade request comes in the two cycles after reset"; \
	  fi; \
	done; \
	if [ -z "$$reason" ]; then \
	  echo "TEST formal.mutant_m030 PASS"; \
	else \
	  echo "TEST formal.mutant_m030 FAIL $$reason"; exit 1; \
	fi
