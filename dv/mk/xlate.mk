# Kernels under Sv39 and Sv48

KERNEL_XLATE_MODES := sv39 sv48

.PHONY: test-kernels-xlate

# Each trace runs remapped through translation, in basic predictor mode
test-kernels-xlate: $(DV_BIN) $(foreach k,$(KERNELS),$(BUILD)/kernels/$(k).checked)
	@mkdir -p $(DV_BUILD)/logs
	@if [ -z "$(KERNELS)" ]; then echo "TEST top.kernels_xlate FAIL no kernel list"; exit 1; fi
	@status=0; for k in $(KERNELS); do for m in $(KERNEL_XLATE_MODES); do \
	  name=kernel_$${k}_$$m; \
	  log=$(DV_BUILD)/logs/$$name.log; \
	  echo "[dv] kernel $$k under $$m"; \
	  timeout $(DV_KERNEL_TIMEOUT) $(COVERAGE_RUN) $(DV_BIN) kernel --trace $(BUILD)/kernels/$$k.trace --name $$k --xlate $$m > $$log 2>&1; \
	  rc=$$?; \
	  if ! grep -q "^TEST top\.$$name " $$log; then \
	    echo "TEST top.$$name FAIL no result line, exit status $$rc" >> $$log; fi; \
	  grep -E "^(TEST|KERNEL|MEASURE) " $$log; \
	  grep -q "^TEST top\.$$name PASS" $$log || status=1; \
	done; done; exit $$status

TEST_TARGETS += test-kernels-xlate
