# Retire check proof, run from the repository root

BUILD ?= build
SBY ?= sby

RCHK_FORMAL_DIR := $(BUILD)/formal_rchk

.PHONY: formal-rchk

# Prove the check at 4 entries and 2-bit lanes by k-induction, then reach its covers
formal-rchk:
	@mkdir -p $(RCHK_FORMAL_DIR)
	@rm -rf $(RCHK_FORMAL_DIR)/rdl_rchk_prove $(RCHK_FORMAL_DIR)/rdl_rchk_cover
	@reason=""; \
	for task in prove cover; do \
	  log=$(RCHK_FORMAL_DIR)/$$task.log; \
	  echo "formal: rdl_rchk $$task, log $$log"; \
	  $(SBY) -f --prefix $(RCHK_FORMAL_DIR)/rdl_rchk dv/formal/rchk/rdl_rchk.sby $$task > $$log 2>&1; \
	  status=$$(cut -d' ' -f1 $(RCHK_FORMAL_DIR)/rdl_rchk_$$task/status 2>/dev/null); \
	  grep -E "Assert failed|Unreached|summary: +(engine|successful|reached|unreached)" $$log | sed 's/^.*\] //'; \
	  if [ "$$status" != PASS ]; then \
	    reason="$$task status $${status:-missing}, see $$log"; break; \
	  fi; \
	  if [ $$task = prove ] && ! grep -q "successful proof by k-induction" $$log; then \
	    reason="prove passed without k-induction, see $$log"; break; \
	  fi; \
	done; \
	if [ -z "$$reason" ]; then \
	  echo "TEST formal.rchk PASS"; \
	else \
	  echo "TEST formal.rchk FAIL $$reason"; exit 1; \
	fi
