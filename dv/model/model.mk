# Protocol models

BUILD ?= build
MODEL_DIR := dv/model
MODEL_BUILD := $(BUILD)/model
MODEL_RUN := MODEL_BUILD=$(MODEL_BUILD) $(MODEL_DIR)/run_model.sh

# Full runs that must pass
define model_pass_runs
	@$(MODEL_RUN) --name mesi_msg --expect pass $(MODEL_DIR)/rdl_mesi_msg.m
	@$(MODEL_RUN) --name mesi_msg_two_lines --expect pass \
		CACHE_COUNT=2 LINE_COUNT=2 PIN_FILLS=false LR_SC=false $(MODEL_DIR)/rdl_mesi_msg.m
	@$(MODEL_RUN) --name lsu_pipe --expect pass --deadlock stuck $(MODEL_DIR)/rdl_lsu_pipe.m
	@$(MODEL_RUN) --name lsu_pipe_three_loads --expect pass --deadlock stuck \
		LOAD_COUNT=3 PIN_FILLS=false ISSUE_LRS=false $(MODEL_DIR)/rdl_lsu_pipe.m
endef

# Variants without one rule each, which must still show their counterexample.
# One thread keeps the search breadth first, so the trace is the shortest.
define model_hole_runs
	@$(MODEL_RUN) --name mesi_msg_unpinned_upgrade --threads 1 \
		--expect "GrantM without data but the S copy is gone" \
		PIN_UPGRADE_COPY=false $(MODEL_DIR)/rdl_mesi_msg.m
	@$(MODEL_RUN) --name mesi_msg_hold_again --threads 1 \
		--expect "snoop held more than once by a pin and once by an LR hold" \
		HOLD_ONCE=false $(MODEL_DIR)/rdl_mesi_msg.m
	@$(MODEL_RUN) --name lsu_pipe_evict_unmarked --deadlock stuck --threads 1 \
		--expect "flag new but data old after fence r,r" \
		EVICT_MARKS_LOADS=false $(MODEL_DIR)/rdl_lsu_pipe.m
	@$(MODEL_RUN) --name lsu_pipe_snoop_during_drain --deadlock stuck --threads 1 \
		--expect "a drained store is never lost" \
		SNOOP_WAITS_FOR_DRAIN=false $(MODEL_DIR)/rdl_lsu_pipe.m
	@$(MODEL_RUN) --name lsu_pipe_victim_under_drain --deadlock stuck --threads 1 \
		--expect "a drained store is never lost" \
		PROTECT_DRAIN_WAY=false $(MODEL_DIR)/rdl_lsu_pipe.m
endef

.PHONY: model model-holes

# Runs one after another, each checker uses two threads
model:
	$(model_pass_runs)
	$(model_hole_runs)
	@echo "model: all checks passed"

model-holes:
	$(model_hole_runs)
