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
              dv/tests/top_tests_probe.list dv/tests/top_tests_events.list \
              dv/tests/top_tests_apb.list
TOP_TESTS  := $(BUILD)/top_tests.list
KNOWN      := dv/tests/known_failures.list
UNITS      := sync_ctrl store_fifo

# Parts of each goal, which make -j runs side by side. A block's make
# include appends its own targets to these lists. Parts behind the longest
# builds come first, because make starts the parts in this order.
LINT_PARTS     := lint-verilator lint-slang lint-voter
ELAB_PARTS     := elab-dcls elab-voter
TEST_PARTS     := test-voter-vl test-top test-unit core-smoke test-voter-sim test-sim
COVERAGE_PARTS := coverage-voter coverage-dcls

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
include dv/foc/foc.mk

VERILATOR       ?= verilator
SLANG           ?= slang
VL_BUILD_FLAGS  := --binary --timing --assert -j $(JOBS) -O2 --x-assign unique --x-initial unique \
                   -Wno-fatal -Wno-lint -Wno-style --error-limit 50
VL_RUN_FLAGS     = +verilator+rand+reset+2 +verilator+seed+{seed}

.PHONY: all lint lint-verilator lint-slang elab elab-dcls test test-build test-build-top \
        test-top test-unit test-sim test-sim-top clean help \
        $(UNITS:%=test-build-unit-%) $(UNITS:%=test-unit-%) $(UNITS:%=test-sim-unit-%)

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
	@echo "make -k -j N GOALS  runs the parts of the goals side by side on N jobs"

# ============================================================================
# Lint
# ============================================================================
lint: $(LINT_PARTS)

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
elab: $(ELAB_PARTS)

elab-dcls:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(TOP)) -f $(RTL_F) > $(BUILD)/elab/elab.log 2>&1; rc=$$?; \
	  cat $(BUILD)/elab/elab.log; exit $$rc

# ============================================================================
# Tests
# ============================================================================
$(TOP_TESTS): $(TOP_LISTS)
	@mkdir -p $(BUILD)
	cat $(TOP_LISTS) > $@

test: $(TEST_PARTS)

# ----------------------------------------------------------------------------
# Verilator builds, each in its own folder
# ----------------------------------------------------------------------------
test-build: test-build-top $(UNITS:%=test-build-unit-%)

test-build-top:
	@mkdir -p $(BUILD)/vl
	$(VERILATOR) $(VL_BUILD_FLAGS) --Mdir $(BUILD)/vl/bya_tb -o Vbya_tb --top-module bya_tb \
	  -f $(RTL_F) -f $(CHK_F) -f $(TB_F) > $(BUILD)/vl/bya_tb.log 2>&1 || { tail -40 $(BUILD)/vl/bya_tb.log; exit 1; }

$(UNITS:%=test-build-unit-%): test-build-unit-%:
	@mkdir -p $(BUILD)/vl
	@echo "$(VERILATOR) unit $*"
	@$(VERILATOR) $(VL_BUILD_FLAGS) --Mdir $(BUILD)/vl/bya_$*_tb -o Vbya_$*_tb \
	  --top-module bya_$*_tb -f $(RTL_F) -f $(CHK_F) -f dv/unit/$*/tb.f \
	  > $(BUILD)/vl/bya_$*_tb.log 2>&1 || { tail -40 $(BUILD)/vl/bya_$*_tb.log; exit 1; }

# ----------------------------------------------------------------------------
# Verilator from a random start state
# ----------------------------------------------------------------------------
test-unit: $(UNITS:%=test-unit-%)

$(UNITS:%=test-unit-%): test-unit-%: test-build-unit-%
	@dv/scripts/run_tests.sh unit-$*-verilator dv/unit/$*/tests.list $(KNOWN) $(BUILD)/logs/unit_$*_vl $(JOBS) \
	  "$(BUILD)/vl/bya_$*_tb/Vbya_$*_tb +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)"

test-top: test-build-top $(TOP_TESTS)
	@dv/scripts/run_tests.sh top-verilator $(TOP_TESTS) $(KNOWN) $(BUILD)/logs/top_vl $(JOBS) \
	  "$(BUILD)/vl/bya_tb/Vbya_tb +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)"

# ----------------------------------------------------------------------------
# Same lists on the simulator, four-state from X
# ----------------------------------------------------------------------------
test-sim: $(UNITS:%=test-sim-unit-%) test-sim-top

$(UNITS:%=test-sim-unit-%): test-sim-unit-%:
	@dv/scripts/run_tests.sh unit-$*-$(SIM_NAME) dv/unit/$*/tests.list $(KNOWN) $(BUILD)/logs/unit_$*_sim $(JOBS) \
	  "$(call SIM_RUN,bya_$*_tb,{seed}) -f $(RTL_F) -f $(CHK_F) -f dv/unit/$*/tb.f +TEST={test} +SEED={seed}"

test-sim-top: $(TOP_TESTS)
	@dv/scripts/run_tests.sh top-$(SIM_NAME) $(TOP_TESTS) $(KNOWN) $(BUILD)/logs/top_sim $(JOBS) \
	  "$(call SIM_RUN,bya_tb,{seed}) -f $(RTL_F) -f $(CHK_F) -f $(TB_F) +TEST={test} +SEED={seed}"

# ============================================================================
# Coverage
# ============================================================================
coverage: $(COVERAGE_PARTS)

clean:
	rm -rf $(BUILD)
