# Concurrent twins of the proved properties on the unit testbenches

TWIN_DIR := $(BUILD)/twins
TWIN_TABLE := dv/formal/twins.tsv

.PHONY: twin-plan

# Write the benches of the unit hooks, then plant each fault of the twin table in a copy
twin-plan:
	@rm -rf $(TWIN_DIR)
	@mkdir -p $(TWIN_DIR)/faults
	@printf '%s\n' $(foreach b,$(SIM_BENCHES),"$(b) $(SIM_TOP_$(b)) $(SIM_ARGS_$(b)) -- $(SIM_FILES_$(b))") \
	  > $(TWIN_DIR)/benches.txt
	@$(PYTHON) dv/formal/twin_runs.py $(TWIN_DIR)/benches.txt $(TWIN_TABLE) $(TWIN_DIR)/faults \
	  --output $(TWIN_DIR)/runs.txt || echo "twins: some faults were not planted, their runs fail"

TEST_TARGETS += test-twins
