# Simulator runs of the unit testbenches with the checkers bound

POPPY ?= poppy
TWIN_TIMEOUT ?= 120
TWIN_SEED ?= 1

.PHONY: test-twins

# Run every bench clean, then every planted fault, and judge each run by its log
test-twins: twin-plan
	@if [ ! -s $(TWIN_DIR)/runs.txt ]; then echo "TEST twins.plan FAIL no run list, see the output above"; exit 1; fi
	@echo "twins: $$(grep -c '^clean\.' $(TWIN_DIR)/runs.txt) clean runs and $$(grep -vc '^clean\.' $(TWIN_DIR)/runs.txt) faults in $(POPPY)"
	@start=$$(date +%s); status=0; \
	while IFS='|' read -r name top expect args files; do \
	  log=$(TWIN_DIR)/$$name.log; \
	  if [ "$$top" = - ]; then \
	    echo "TEST twins.$$name FAIL fault not planted, see twin-plan output"; status=1; continue; \
	  fi; \
	  timeout $(TWIN_TIMEOUT) $(POPPY) sim --top $$top --seed $(TWIN_SEED) $$args $$files < /dev/null > $$log 2>&1; \
	  rc=$$?; \
	  fired=$$(grep -A1 '^ERROR: ' $$log | sed -n 's/^ *Time: .*Scope: .*\.\([A-Za-z0-9_]*\)\(\[[0-9]*\]\)*$$/\1/p' | sort -u | tr '\n' ' '); \
	  if [ "$$expect" = - ]; then \
	    if [ $$rc -eq 124 ]; then result="FAIL time-out after $(TWIN_TIMEOUT) s"; \
	    elif [ -n "$$fired" ]; then result="FAIL assertions fired: $$fired"; \
	    elif grep -q 'warning: ' $$log; then result="FAIL $$(grep -m1 'warning: ' $$log)"; \
	    elif grep -q '^TEST .* FAIL' $$log; then result="FAIL $$(grep -m1 '^TEST .* FAIL' $$log)"; \
	    elif [ $$rc -ne 0 ]; then result="FAIL exit status $$rc, see $$log"; \
	    elif ! grep -q '^TEST .* PASS' $$log; then result="FAIL no result line, see $$log"; \
	    else result=PASS; fi; \
	  else \
	    if echo " $$fired" | grep -q " $$expect "; then result="PASS $$expect fired"; \
	    elif [ $$rc -eq 124 ]; then result="FAIL time-out after $(TWIN_TIMEOUT) s, $$expect did not fire"; \
	    else result="FAIL $$expect did not fire (fired: $${fired:-none}), see $$log"; fi; \
	  fi; \
	  echo "TEST twins.$$name $$result"; \
	  case "$$result" in PASS*) ;; *) status=1 ;; esac; \
	done < $(TWIN_DIR)/runs.txt; \
	echo "twins: all runs took $$(( $$(date +%s) - start )) s"; \
	exit $$status
