# ============================================================================
# Makefile : lint, elaboration, tests and models of the lockstep checker
# ============================================================================

SHELL      := /bin/bash
BUILD      ?= build
JOBS       ?= $(shell nproc)
TOP        := bya_dcls

RTL_F      := rtl/bya_dcls.f
CHK_F      := rtl/bya_dcls_chk.f
TB_F       := dv/tb/bya_tb.f
TOP_LISTS  := dv/tests/top_tests.list dv/tests/top_tests_devread.list \
              dv/tests/top_tests_regs.list dv/tests/top_tests_campaign.list \
              dv/tests/top_tests_closure.list dv/tests/top_tests_reqpath.list \
              dv/tests/top_tests_probe.list
TOP_TESTS  := $(BUILD)/top_tests.list
KNOWN      := dv/tests/known_failures.list
UNITS      := sync_ctrl store_fifo

.DEFAULT_GOAL := all

include tools/tools.mk
include tools/synth.mk
include tools/signoff.mk
-include dv/coverage.mk
-include dv/programs.mk
-include dv/model/model.mk
-include dv/formal/formal.mk
-include dv/mutants/mutants.mk
-include dv/campaign.mk
include dv/voter/voter.mk

VERILATOR       ?= verilator
SLANG           ?= slang
VL_BUILD_FLAGS  := --binary --timing --assert -j $(JOBS) -O2 --x-assign unique --x-initial unique \
                   -Wno-fatal -Wno-lint -Wno-style --error-limit 50
VL_RUN_FLAGS     = +verilator+rand+reset+2 +verilator+seed+{seed}

.PHONY: all lint lint-verilator lint-slang elab test test-build test-top test-unit \
        test-sim clean help

all: lint elab test

help:
	@echo "make lint    Verilator -Wall and slang on the RTL, with and without checkers"
	@echo "make elab    synthesis front end: no latch, loop, undriven or multiply driven net"
	@echo "make test    unit and top-level tests on Verilator and on the simulator"
	@echo "make model   Murphi models of the epoch protocol and the load path"
	@echo "make formal  SymbiYosys proofs at small sizes"
	@echo "make programs  rebuild the pitch-loop programs, commit logs and traces"
	@echo "make synth   synthesis of the whole design at the slow corner"
	@echo "make coverage  line and branch coverage of the RTL, 90% each"
	@echo "make mutants   deliberate one-line RTL faults against the tests"
	@echo "make pnr     layout of each unit at both corners, outside CI"
	@echo "make equiv   equivalence of each routed netlist with its RTL"
	@echo "make gls     synthesized netlist: one top-level test and a reset check from X"
	@echo "make test SEEDS=N  adds N seeds of the random fault campaign"

# ============================================================================
# Lint
# ============================================================================
lint: lint-verilator lint-slang lint-voter

lint-verilator:
	$(VERILATOR) --lint-only -Wall rtl/lint/bya_waivers.vlt -f $(RTL_F) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall rtl/lint/bya_waivers.vlt -f $(RTL_F) -f $(CHK_F) --top-module $(TOP)

# Every slang warning fails the build except these rules:
#   unused-package-parameter  the package also carries the image map and widths
#                             that only the testbench, checkers and header read
#   unused-but-set-net        nets named unused_* tie off inputs that are
#                             deliberately ignored, such as APB's pprot
SLANG_WAIVE := -Wno-unused-package-parameter -Wno-unused-but-set-net

lint-slang:
	$(SLANG) -f $(RTL_F) --top $(TOP) -Weverything $(SLANG_WAIVE) -Werror
	$(SLANG) -f $(RTL_F) -f $(CHK_F) --top $(TOP) -Weverything $(SLANG_WAIVE) -Werror

# ============================================================================
# Elaboration check
# ============================================================================
elab: elab-voter
	@mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(TOP)) -f $(RTL_F) > $(BUILD)/elab/elab.log 2>&1; rc=$$?; \
	  cat $(BUILD)/elab/elab.log; exit $$rc

# ============================================================================
# Tests
# ============================================================================
$(TOP_TESTS): $(TOP_LISTS)
	@mkdir -p $(BUILD)
	cat $(TOP_LISTS) > $@

test: test-build $(TOP_TESTS)
	@rc=0; \
	for unit in $(UNITS); do \
	  dv/scripts/run_tests.sh unit-$$unit-verilator dv/unit/$$unit/tests.list $(KNOWN) \
	    $(BUILD)/logs/unit_$${unit}_vl $(JOBS) \
	    "$(BUILD)/vl/bya_$${unit}_tb/Vbya_$${unit}_tb +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)" || rc=1; \
	done; \
	dv/scripts/run_tests.sh top-verilator $(TOP_TESTS) $(KNOWN) $(BUILD)/logs/top_vl $(JOBS) \
	  "$(BUILD)/vl/bya_tb/Vbya_tb +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)" || rc=1; \
	$(MAKE) --no-print-directory test-sim || rc=1; \
	$(MAKE) --no-print-directory core-smoke || rc=1; \
	$(MAKE) --no-print-directory test-voter || rc=1; \
	exit $$rc

test-build:
	@mkdir -p $(BUILD)/vl
	$(VERILATOR) $(VL_BUILD_FLAGS) --Mdir $(BUILD)/vl/bya_tb -o Vbya_tb --top-module bya_tb \
	  -f $(RTL_F) -f $(CHK_F) -f $(TB_F) > $(BUILD)/vl/bya_tb.log 2>&1 || { tail -40 $(BUILD)/vl/bya_tb.log; exit 1; }
	@for unit in $(UNITS); do \
	  echo "$(VERILATOR) unit $$unit"; \
	  $(VERILATOR) $(VL_BUILD_FLAGS) --Mdir $(BUILD)/vl/bya_$${unit}_tb -o Vbya_$${unit}_tb \
	    --top-module bya_$${unit}_tb -f $(RTL_F) -f $(CHK_F) -f dv/unit/$$unit/tb.f \
	    > $(BUILD)/vl/bya_$${unit}_tb.log 2>&1 || { tail -40 $(BUILD)/vl/bya_$${unit}_tb.log; exit 1; }; \
	done

# Same lists on the simulator, four-state from X
test-sim: $(TOP_TESTS)
	@rc=0; \
	for unit in $(UNITS); do \
	  dv/scripts/run_tests.sh unit-$$unit-$(SIM_NAME) dv/unit/$$unit/tests.list $(KNOWN) \
	    $(BUILD)/logs/unit_$${unit}_sim $(JOBS) \
	    "$(call SIM_RUN,bya_$${unit}_tb,{seed}) -f $(RTL_F) -f $(CHK_F) -f dv/unit/$$unit/tb.f +TEST={test} +SEED={seed}" \
	    || rc=1; \
	done; \
	dv/scripts/run_tests.sh top-$(SIM_NAME) $(TOP_TESTS) $(KNOWN) $(BUILD)/logs/top_sim $(JOBS) \
	  "$(call SIM_RUN,bya_tb,{seed}) -f $(RTL_F) -f $(CHK_F) -f $(TB_F) +TEST={test} +SEED={seed}" || rc=1; \
	exit $$rc

clean:
	rm -rf $(BUILD)
