# Hash-table kernel built with atomics

.PHONY: test-kernel-atomics

TEST_TARGETS += test-kernel-atomics

KERNEL_AMO_BUILD := $(BUILD)/amo
KERNEL_AMO_TRACE := $(KERNEL_AMO_BUILD)/kernels/hash_update.trace

test-kernel-atomics: $(DV_BIN)
	@mkdir -p $(DV_BUILD)/logs
	@echo "[dv] kernel hash_update built with LR, SC and AMOs"
	@$(MAKE) --no-print-directory -f $(DV_DIR)/kernels.mk $(KERNEL_AMO_BUILD)/kernels/hash_update.checked \
	  BUILD=$(KERNEL_AMO_BUILD) HASH_USE_AMO=1 > $(DV_BUILD)/logs/kernel_hash_update_amo_build.log 2>&1 || { \
	  tail -20 $(DV_BUILD)/logs/kernel_hash_update_amo_build.log; \
	  echo "TEST top.kernel_hash_update_amo FAIL trace not built"; exit 1; }
	@log=$(DV_BUILD)/logs/kernel_hash_update_amo.log; \
	timeout $(DV_KERNEL_TIMEOUT) $(COVERAGE_RUN) $(DV_BIN) kernel --trace $(KERNEL_AMO_TRACE) --name hash_update_amo > $$log 2>&1; \
	rc=$$?; \
	if ! grep -q "^TEST top\.kernel_hash_update_amo " $$log; then \
	  echo "TEST top.kernel_hash_update_amo FAIL no result line, exit status $$rc" >> $$log; fi; \
	grep -E "^(TEST|KERNEL) " $$log; \
	grep -q "^TEST top\.kernel_hash_update_amo PASS" $$log
