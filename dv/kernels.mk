# LSU kernel traces

KERNELS_MK_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# Save the default goal, because the first rule below would otherwise take
# it over in an including makefile.
KERNELS_MK_STANDALONE := $(if $(filter 1,$(words $(MAKEFILE_LIST))),1)
KERNELS_MK_SAVED_GOAL := $(.DEFAULT_GOAL)

BUILD        ?= build
RISCV_PREFIX ?= riscv64-unknown-elf-
SPIKE        ?= spike
PYTHON       ?= python3
HASH_USE_AMO ?= 0

# List the kernels
KERNELS := spill_loop llist_insert memcpy_overlap quicksort hash_update

# Set paths and compiler
KERNEL_SRC_DIR := $(KERNELS_MK_DIR)/tests/cases/kernels
KERNEL_SCRIPTS := $(KERNELS_MK_DIR)/scripts
KERNEL_OUT     := $(BUILD)/kernels

KERNEL_CC      := $(RISCV_PREFIX)gcc
KERNEL_OBJDUMP := $(RISCV_PREFIX)objdump

KERNEL_CFLAGS  := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -g \
                  -ffreestanding -fno-builtin -fno-tree-loop-distribute-patterns \
                  -fno-common -Wall -Wextra -Werror -I$(KERNEL_SRC_DIR)/common
KERNEL_LDFLAGS := -nostdlib -nostartfiles -static -T $(KERNEL_SRC_DIR)/common/link.ld

# Reserve s2-s11 and t3-t6 in spill_loop so that GCC runs out of registers
# and spills inside the loop.
KERNEL_CFLAGS_spill_loop := $(foreach r,s2 s3 s4 s5 s6 s7 s8 s9 s10 s11 t3 t4 t5 t6,-ffixed-$(r))
ifeq ($(HASH_USE_AMO),1)
KERNEL_CFLAGS_hash_update := -DHASH_USE_AMO
endif

# Give Spike the RAM region of link.ld. The instruction cap only stops a
# runaway kernel, whose run never writes tohost and is rejected later.
KERNEL_SPIKE_FLAGS   := --isa=rv64gc -m0x80000000:0x200000 --log-commits -l
KERNEL_SPIKE_MAXINSN ?= 1000000
KERNEL_SPIKE_TIMEOUT ?= 300

# Match forbidden instructions
KERNEL_FP_MEM_RE := [[:space:]](c\.)?f(l|s)[bhwdq](sp)?[[:space:]]
KERNEL_ATOMIC_RE := [[:space:]](lr|sc|amo[a-z]+)\.[wd]

KERNEL_COMMON := $(KERNEL_SRC_DIR)/common/crt0.S $(KERNEL_SRC_DIR)/common/link.ld \
                 $(KERNEL_SRC_DIR)/common/kernel.h
KERNEL_CHECKED := $(patsubst %,$(KERNEL_OUT)/%.checked,$(KERNELS))

# Build, run and check every kernel
.PHONY: kernels kernels-clean kernels-force
kernels: $(KERNEL_CHECKED)
	@echo "[kernels] all $(words $(KERNELS)) kernels passed; traces in $(KERNEL_OUT)/:"
	@for k in $(KERNELS); do \
	  printf '[kernels]   %-15s %s %s\n' $$k "$$(sed -n 's/^# insns \([0-9]*\).*/insns \1/p' $(KERNEL_OUT)/$$k.trace)" \
	    "$$(sed -n 's/^# ops /ops /p' $(KERNEL_OUT)/$$k.trace)"; \
	done

# Remove the kernel outputs
kernels-clean:
	rm -rf $(KERNEL_OUT)

# Rebuild on a change of flags or atomics
$(KERNEL_OUT)/flags.txt: kernels-force
	@mkdir -p $(@D)
	@echo '$(KERNEL_CFLAGS) $(KERNEL_LDFLAGS) HASH_USE_AMO=$(HASH_USE_AMO) $(KERNEL_CFLAGS_spill_loop)' \
	  | cmp -s - $@ || echo '$(KERNEL_CFLAGS) $(KERNEL_LDFLAGS) HASH_USE_AMO=$(HASH_USE_AMO) $(KERNEL_CFLAGS_spill_loop)' > $@

kernels-force:

# Compile crt0 and the kernel
define KERNEL_ELF_RECIPE
	@mkdir -p $(@D)
	@echo "[kernels] $*: compile $(notdir $<)"
	@$(KERNEL_CC) $(KERNEL_CFLAGS) $(KERNEL_CFLAGS_$*) $(KERNEL_LDFLAGS) \
	  $(KERNEL_SRC_DIR)/common/crt0.S $< -o $@
endef

$(KERNEL_OUT)/%.elf: $(KERNEL_SRC_DIR)/%.c $(KERNEL_COMMON) $(KERNEL_OUT)/flags.txt
	$(KERNEL_ELF_RECIPE)

$(KERNEL_OUT)/%.elf: $(KERNEL_SRC_DIR)/%.S $(KERNEL_COMMON) $(KERNEL_OUT)/flags.txt
	$(KERNEL_ELF_RECIPE)

# Refuse floating-point memory ops, and atomics unless asked for
$(KERNEL_OUT)/%.dis: $(KERNEL_OUT)/%.elf
	@echo "[kernels] $*: isa check"
	@$(KERNEL_OBJDUMP) -d $< > $@.tmp
	@if grep -En '$(KERNEL_FP_MEM_RE)' $@.tmp; then \
	  echo "[kernels] $*: FAIL: floating-point memory instructions in the kernel" >&2; exit 1; fi
	@if [ "$(HASH_USE_AMO)" != 1 ] && grep -En '$(KERNEL_ATOMIC_RE)' $@.tmp; then \
	  echo "[kernels] $*: FAIL: atomics in a kernel built without HASH_USE_AMO=1" >&2; exit 1; fi
	@mv $@.tmp $@

# Run the kernel on Spike
$(KERNEL_OUT)/%.log: $(KERNEL_OUT)/%.elf $(KERNEL_OUT)/%.dis
	@echo "[kernels] $*: spike"
	@rm -f $@ $@.tmp
	@status=0; timeout $(KERNEL_SPIKE_TIMEOUT) $(SPIKE) $(KERNEL_SPIKE_FLAGS) \
	  --instructions=$(KERNEL_SPIKE_MAXINSN) --log=$@.tmp $< \
	  > $(KERNEL_OUT)/$*.spike.out 2>&1 || status=$$?; \
	if [ $$status -ne 0 ]; then \
	  echo "[kernels] $*: FAIL: spike exited with status $$status (kernel failure code, or 124 = timeout)" >&2; \
	  cat $(KERNEL_OUT)/$*.spike.out >&2; \
	  if grep -q dtc $(KERNEL_OUT)/$*.spike.out; then \
	    echo "[kernels] hint: Spike needs dtc (apt-get install device-tree-compiler)" >&2; fi; \
	  exit 1; fi
	@mv $@.tmp $@

# Convert the log to a trace
$(KERNEL_OUT)/%.trace: $(KERNEL_OUT)/%.log $(KERNEL_OUT)/%.elf $(KERNEL_SCRIPTS)/spike_trace.py
	@echo "[kernels] $*: convert"
	@$(PYTHON) $(KERNEL_SCRIPTS)/spike_trace.py --name $* --elf $(KERNEL_OUT)/$*.elf --log $< --out $@

# Replay the trace
$(KERNEL_OUT)/%.checked: $(KERNEL_OUT)/%.trace $(KERNEL_SCRIPTS)/trace_check.py
	@echo "[kernels] $*: check"
	@$(PYTHON) $(KERNEL_SCRIPTS)/trace_check.py $<
	@touch $@

# Keep intermediate files for debugging
.SECONDARY: $(foreach k,$(KERNELS),$(addprefix $(KERNEL_OUT)/$(k),.elf .dis .log .trace))

# Restore the default goal
ifeq ($(KERNELS_MK_STANDALONE),)
.DEFAULT_GOAL := $(KERNELS_MK_SAVED_GOAL)
endif
