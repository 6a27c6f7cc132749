# ============================================================================
# signoff.mk : layout, equivalence and netlist simulation
# ============================================================================

SIGNOFF_SAVED_GOAL := $(.DEFAULT_GOAL)

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------
# The units laid out, each as its own top, come from the layout config
PNR_UNITS       ?= $(shell sed -n 's/^PNR_UNITS *[:?]*= *//p' $(PNR_CONFIG))
PNR_THREADS     ?= 4
PNR_REPORT_TCL  := syn/report_signoff.tcl
PNR_CHECK       := syn/check_pnr.sh

EQUIV_DIR       ?= $(BUILD)/equiv
EQUIV_WALL_S    ?= 900
EQUIV_THREADS   ?= 2
RTL_SOURCES      = $(shell grep -v -E '^[[:space:]]*(\#|//|-|$$)' $(RTL_F))

GLS_DIR         ?= $(BUILD)/gls
GLS_TEST        ?= rb_devread_late
GLS_SEED        ?= 1
GLS_CELLS       := $(wildcard $(ASAP7_DIR)/verilog/stdcell/*RVT*.v) \
                   $(ASAP7_DIR)/verilog/stdcell/empty.v
GLS_MODELS      := rtl/macro/bya_macro.f
GLS_PKGS        := rtl/bya_pkg.sv rtl/bya_secded_pkg.sv
GLS_TB_F        := dv/gls/bya_gls_tb.f
GLS_TB_TOP      := bya_tb
GLS_RESET_TB    := dv/gls/bya_gls_reset_tb.sv
GLS_RUN          = poppy sim --top $(1) --seed $(GLS_SEED) -timeout $(SIM_TIMEOUT_TICKS) -nospecify \
                   $(foreach f,$(GLS_CELLS),-v $(f)) $(foreach f,$(GLS_MODELS),-f $(f))

# The voter's netlist test and reset check, with no macro models
ifeq ($(BLOCK),voter)
EQUIV_DIR       := $(BUILD)/voter/equiv
GLS_DIR         := $(BUILD)/voter/gls
GLS_TEST        := random_vote
GLS_MODELS      :=
GLS_PKGS        := rtl/bya_voter_pkg.sv
GLS_TB_F        := dv/gls/bya_voter_gls_tb.f
GLS_TB_TOP      := bya_voter_tb
GLS_RESET_TB    := dv/gls/bya_voter_gls_reset_tb.sv
endif

# The controller's netlist test and reset check, with no macro models
ifeq ($(BLOCK),foc)
EQUIV_DIR       := $(BUILD)/foc/equiv
GLS_DIR         := $(BUILD)/foc/gls
GLS_TEST        := iq_step
GLS_MODELS      :=
GLS_PKGS        := rtl/bya_foc_pkg.sv
GLS_TB_F        := dv/gls/bya_foc_gls_tb.f
GLS_TB_TOP      := bya_foc_tb
GLS_RESET_TB    := dv/gls/bya_foc_gls_reset_tb.sv
endif

# The flow's Makefile is run serially and stops at its first error
FLOW_ARGS        = -j1 -S -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
                   DESIGN_NAME=bya_$(1) WORK_HOME=$(abspath $(PNR_DIR)/$(1)/flow) \
                   OPENROAD_EXE=$$(command -v $(PNR_TOOL)) NUM_CORES=$(PNR_THREADS) \
                   SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/$(1)/syn/bya_$(1).v)

.PHONY: pnr pnr-unit equiv equiv-unit equiv-rtl gls gls-test gls-reset

# ============================================================================
# Layout, unit by unit
# ============================================================================
# With make -j2 two units are laid out at once; give each PNR_THREADS=2 to
# stay within four threads.
pnr:
	@test -n "$(PNR_UNITS)" || { echo "pnr: no PNR_UNITS in $(PNR_CONFIG)"; exit 1; }
	@rc=0; $(MAKE) --no-print-directory -k $(addprefix pnr-unit-,$(PNR_UNITS)) || rc=1; \
	echo; echo "Layout figures (make pnr):"; \
	for unit in $(PNR_UNITS); do \
	  cat $(PNR_DIR)/$$unit/figures.txt 2>/dev/null || { echo "bya_$$unit: no figures"; rc=1; }; \
	done; \
	exit $$rc

# Pattern targets, so not phony: make skips pattern rules for phony targets
pnr-unit-%:
	@$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$*

pnr-unit:
	@test -n "$(PNR_UNIT)" || { echo "pnr-unit: set PNR_UNIT"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr-unit: FLOW_HOME is not set"; exit 1; }
	@command -v $(PNR_TOOL) > /dev/null || { echo "pnr-unit: $(PNR_TOOL) not found"; exit 1; }
	@rm -rf $(PNR_DIR)/$(PNR_UNIT) && mkdir -p $(PNR_DIR)/$(PNR_UNIT)/flow
	@echo "pnr: bya_$(PNR_UNIT) synthesis"
	@$(MAKE) --no-print-directory synth SYNTH_TOP=bya_$(PNR_UNIT) SYNTH_DIR=$(PNR_DIR)/$(PNR_UNIT)/syn \
	  SYNTH_FOCUS= SYNTH_STAGES=$(PNR_DIR)/$(PNR_UNIT)/stages > $(PNR_DIR)/$(PNR_UNIT)/synth.txt 2>&1 \
	  || { tail -20 $(PNR_DIR)/$(PNR_UNIT)/synth.txt; exit 1; }
	@grep '^synth: .*\(cells\|layout estimate\)' $(PNR_DIR)/$(PNR_UNIT)/synth.txt
	@echo "pnr: bya_$(PNR_UNIT) layout with $(PNR_TOOL) on $(PNR_THREADS) threads"
	@$(MAKE) --no-print-directory $(call FLOW_ARGS,$(PNR_UNIT)) finish \
	  > $(PNR_DIR)/$(PNR_UNIT)/flow.log 2>&1 || { tail -30 $(PNR_DIR)/$(PNR_UNIT)/flow.log; exit 1; }
	@$(MAKE) --no-print-directory $(call FLOW_ARGS,$(PNR_UNIT)) \
	  RUN_SCRIPT=$(abspath $(PNR_REPORT_TCL)) SIGNOFF_REPORT=$(abspath $(PNR_DIR)/$(PNR_UNIT)/signoff.txt) run \
	  > $(PNR_DIR)/$(PNR_UNIT)/report.log 2>&1 || { tail -20 $(PNR_DIR)/$(PNR_UNIT)/report.log; exit 1; }
	@$(PNR_CHECK) $(PNR_DIR)/$(PNR_UNIT)/flow bya_$(PNR_UNIT) $(PNR_DIR)/$(PNR_UNIT)/signoff.txt \
	  > $(PNR_DIR)/$(PNR_UNIT)/figures.txt; rc=$$?; cat $(PNR_DIR)/$(PNR_UNIT)/figures.txt; exit $$rc

# ============================================================================
# Equivalence of each routed netlist with its RTL
# ============================================================================
# eqcheck refuses inputs in its working folder and paths through symbolic
# links, so each unit runs in its own real folder with the inputs in in/.
equiv:
	@test -n "$(PNR_UNITS)" || { echo "equiv: no PNR_UNITS in $(PNR_CONFIG)"; exit 1; }
	@rc=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory equiv-unit EQUIV_UNIT=$$unit || rc=1; \
	done; exit $$rc

equiv-unit:
	@test -n "$(EQUIV_UNIT)" || { echo "equiv-unit: set EQUIV_UNIT"; exit 1; }
	@netlist=$(PNR_DIR)/$(EQUIV_UNIT)/flow/results/asap7/bya_$(EQUIV_UNIT)/base/6_final.v; \
	  test -s $$netlist || { echo "equiv: bya_$(EQUIV_UNIT): no routed netlist $$netlist, run make pnr"; exit 1; }; \
	  test -d $(PNR_DIR)/$(EQUIV_UNIT)/stages || { echo "equiv: bya_$(EQUIV_UNIT): no synthesis stages"; exit 1; }; \
	  dir=$$(realpath -m $(EQUIV_DIR)/$(EQUIV_UNIT)); rm -rf $$dir && mkdir -p $$dir/in; \
	  cp $$netlist $$dir/in/net.v && cp -r $(PNR_DIR)/$(EQUIV_UNIT)/stages $$dir/in/st
	@dir=$$(realpath -m $(EQUIV_DIR)/$(EQUIV_UNIT)); \
	  $(SYNTH_TOOL) ref --top bya_$(EQUIV_UNIT) $(foreach f,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),--lib $(f)) \
	    -o $$dir/in/ref.v --findings $$dir/findings.txt $(RTL_SOURCES) > $$dir/ref.log 2>&1 \
	    || { tail -20 $$dir/ref.log; echo "equiv: bya_$(EQUIV_UNIT): reference not written"; exit 1; }; \
	  libs=$$(printf "'%s', " $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)); \
	  { echo "input_paths:"; \
	    echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	    echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
	    echo "verilog_design1_top: 'bya_$(EQUIV_UNIT)'"; \
	    echo "verilog_design2_top: 'bya_$(EQUIV_UNIT)'"; \
	    echo "liberty_files: [$${libs%, }]"; \
	    echo "mode: replace"; \
	    echo "golden_x: free"; \
	    echo "coarse_cells: true"; \
	    echo "clock: ['clk_i']"; \
	    echo "hints: ['in/st']"; \
	    echo "budget_wall_s: $(EQUIV_WALL_S)"; \
	    echo "threads: $(EQUIV_THREADS)"; } > $$dir/job.yaml; \
	  cd $$dir && $(EQUIV_RUN) --config job.yaml > eqcheck.log 2>&1; rc=$$?; \
	  verdict=$$(grep -m1 -o 'Verdict: .*' eqcheck.log | cut -c1-100); \
	  echo "equiv: bya_$(EQUIV_UNIT): exit $$rc, $${verdict:-no verdict} (make equiv)"; \
	  exit $$rc

# ----------------------------------------------------------------------------
# A unit's present RTL against the RTL of an earlier commit
# ----------------------------------------------------------------------------
# make equiv-rtl EQUIV_UNIT=signature EQUIV_BASE=c8f9f87
# EQUIV_RESET=rst_ni starts both designs from one cycle of reset, for units
# whose pipeline registers agree only once a valid flag has loaded them.
EQUIV_RESET     ?=
equiv-rtl:
	@test -n "$(EQUIV_UNIT)" || { echo "equiv-rtl: set EQUIV_UNIT"; exit 1; }
	@test -n "$(EQUIV_BASE)" || { echo "equiv-rtl: set EQUIV_BASE to a commit"; exit 1; }
	@EQUIV_RESET=$(EQUIV_RESET) EQUIV_WALL_S=$(EQUIV_WALL_S) EQUIV_THREADS=$(EQUIV_THREADS) \
	  tools/equiv_rtl.sh $(EQUIV_UNIT) $(EQUIV_BASE) $(BUILD)

# ============================================================================
# Netlist simulation
# ============================================================================
# The synthesized netlist of the whole design, from X with the platform's
# cell models and no timing checks: one top-level test, then the reset check.
gls: synth
	@rc=0; $(MAKE) --no-print-directory gls-test || rc=1; \
	$(MAKE) --no-print-directory gls-reset || rc=1; exit $$rc

gls-test:
	@test -s $(SYNTH_DIR)/$(SYNTH_TOP).v || { echo "gls: no netlist, run make synth"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@echo "gls: $(GLS_TEST) seed $(GLS_SEED) on $(SYNTH_DIR)/$(SYNTH_TOP).v"
	@$(call GLS_RUN,$(GLS_TB_TOP)) $(GLS_PKGS) $(SYNTH_DIR)/$(SYNTH_TOP).v -f $(GLS_TB_F) \
	  +TEST=$(GLS_TEST) +SEED=$(GLS_SEED) > $(GLS_DIR)/$(GLS_TEST).log 2>&1; rc=$$?; \
	  result=$$(grep -m1 -E 'TEST (PASSED|FAILED)' $(GLS_DIR)/$(GLS_TEST).log); \
	  echo "gls: $${result:-no result}, exit $$rc, log $(GLS_DIR)/$(GLS_TEST).log"; \
	  [ $$rc = 0 ] && echo "$$result" | grep -q PASSED

gls-reset:
	@test -s $(SYNTH_DIR)/$(SYNTH_TOP).v || { echo "gls: no netlist, run make synth"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@$(call GLS_RUN,$(basename $(notdir $(GLS_RESET_TB)))) $(GLS_PKGS) $(SYNTH_DIR)/$(SYNTH_TOP).v $(GLS_RESET_TB) \
	  > $(GLS_DIR)/reset.log 2>&1; rc=$$?; \
	  result=$$(grep -m1 -E 'TEST (PASSED|FAILED)' $(GLS_DIR)/reset.log); \
	  grep -m5 'unknown control' $(GLS_DIR)/reset.log; \
	  echo "gls: $${result:-no result}, exit $$rc, log $(GLS_DIR)/reset.log"; \
	  [ $$rc = 0 ] && echo "$$result" | grep -q PASSED

.DEFAULT_GOAL := $(SIGNOFF_SAVED_GOAL)
