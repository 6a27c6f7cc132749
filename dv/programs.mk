# ============================================================================
# programs.mk : pitch-loop programs, Spike logs, traces and memory images
# ============================================================================

PROGRAMS_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
PITCH_DIR      := $(PROGRAMS_DIR)/tests/cases/pitch
PITCH_SCRIPT   := $(PROGRAMS_DIR)/scripts/spike2trace.py
BUILD          ?= build
PITCH_BUILD    := $(BUILD)/programs

RISCV_PREFIX   ?= riscv64-unknown-elf-
SPIKE          ?= $(shell python3 -c "import os, riscv; print(os.path.join(os.path.dirname(riscv.__file__), 'data', 'bin', 'spike'))" 2>/dev/null)
PYTHON         ?= python3

PITCH_PROGRAMS := pitch_main pitch_store pitch_irq
PITCH_COMMON   := $(addprefix $(PITCH_DIR)/,crt.S control.c samples.c pitch.h samples.h link.ld)

PITCH_CFLAGS   := -march=rv32imf -mabi=ilp32f -O2 -ffreestanding -nostdlib -nostartfiles \
                  -fno-tree-loop-distribute-patterns -msmall-data-limit=0 -mno-relax \
                  -Wall -Wextra -Werror -Wl,--no-warn-rwx-segments
SPIKE_FLAGS    := --isa=rv32imf --priv=m \
                  -m0x40000000:0x10000,0x50000000:0x10000,0x80000000:0x10000 \
                  -l --log-commits --instructions=20000000

PITCH_OUTPUTS  := $(foreach p,$(PITCH_PROGRAMS),$(addprefix $(PITCH_DIR)/$(p),.log.gz .trace .img))

.PHONY: programs programs-check
programs: programs-check $(PITCH_OUTPUTS)

# Spike needs the device-tree compiler to build its boot ROM
programs-check:
	@test -x "$(SPIKE)" || { echo "programs: Spike not found (set SPIKE)"; exit 1; }
	@command -v $(RISCV_PREFIX)gcc > /dev/null || { echo "programs: $(RISCV_PREFIX)gcc not found"; exit 1; }
	@command -v dtc > /dev/null || { echo "programs: dtc not found"; exit 1; }
	@$(SPIKE) --help 2>&1 | grep -q -- --log-commits || { echo "programs: $(SPIKE) lacks --log-commits"; exit 1; }

$(PITCH_BUILD)/%.elf: $(PITCH_DIR)/%.c $(PITCH_COMMON) | programs-check
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(PITCH_CFLAGS) -T $(PITCH_DIR)/link.ld -o $@ \
	  $(PITCH_DIR)/crt.S $(PITCH_DIR)/control.c $(PITCH_DIR)/samples.c $<

# The log is compressed without a time stamp so that a rebuild is reproducible
$(PITCH_DIR)/%.log.gz: $(PITCH_BUILD)/%.elf
	$(SPIKE) $(SPIKE_FLAGS) --log=$(PITCH_BUILD)/$*.log $<
	gzip -n -9 -c $(PITCH_BUILD)/$*.log > $@

$(PITCH_DIR)/%.trace: $(PITCH_DIR)/%.log.gz $(PITCH_BUILD)/%.elf $(PITCH_SCRIPT)
	$(PYTHON) $(PITCH_SCRIPT) trace --elf $(PITCH_BUILD)/$*.elf $< $@

$(PITCH_DIR)/%.img: $(PITCH_BUILD)/%.elf $(PITCH_SCRIPT)
	$(PYTHON) $(PITCH_SCRIPT) image $< $@

# Keep the ELF files for the converter's memory check
.SECONDARY: $(foreach p,$(PITCH_PROGRAMS),$(PITCH_BUILD)/$(p).elf)

# ============================================================================
# Core-model smoke tests
# ============================================================================
CORE_SMOKE_F    := $(PROGRAMS_DIR)/tb/bya_core_model_smoke.f
CORE_SMOKE_LIST := $(PITCH_DIR)/smoke.list
CORE_SMOKE_VL   := $(BUILD)/vl/bya_core_model_smoke

.PHONY: core-smoke
core-smoke:
	@mkdir -p $(CORE_SMOKE_VL)
	$(VERILATOR) $(VL_BUILD_FLAGS) --Mdir $(CORE_SMOKE_VL) -o Vbya_core_model_smoke \
	  --top-module bya_core_model_smoke -f $(CORE_SMOKE_F) > $(CORE_SMOKE_VL).log 2>&1 \
	  || { tail -40 $(CORE_SMOKE_VL).log; exit 1; }
	@rc=0; \
	$(PROGRAMS_DIR)/scripts/run_tests.sh core-smoke-verilator $(CORE_SMOKE_LIST) $(KNOWN) \
	  $(BUILD)/logs/core_smoke_vl $(JOBS) \
	  "$(CORE_SMOKE_VL)/Vbya_core_model_smoke +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)" || rc=1; \
	$(PROGRAMS_DIR)/scripts/run_tests.sh core-smoke-$(SIM_NAME) $(CORE_SMOKE_LIST) $(KNOWN) \
	  $(BUILD)/logs/core_smoke_sim $(JOBS) \
	  "$(call SIM_RUN,bya_core_model_smoke,{seed}) -f $(CORE_SMOKE_F) +TEST={test} +SEED={seed}" \
	  || rc=1; \
	exit $$rc
