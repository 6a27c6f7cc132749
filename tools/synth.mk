# ============================================================================
# synth.mk : gatesyn synthesis of the whole design at the slow corner
# ============================================================================

# Leave the default goal to the including Makefile
SYNTH_SAVED_GOAL := $(.DEFAULT_GOAL)

SYNTH_TOP       ?= $(TOP)
SYNTH_DIR       ?= $(BUILD)/syn
SYNTH_SDC       ?= syn/bya_dcls.sdc syn/bya_synth_reset.sdc
SYNTH_RESET     ?= rst_ni
SYNTH_THREADS   ?= $(JOBS)
SYNTH_TOOL      ?= $(or $(SYNTH_RUN),gatesyn)

# ----------------------------------------------------------------------------
# ASAP7 slow corner, RVT
# ----------------------------------------------------------------------------
ASAP7_DIR       ?= $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR   := $(ASAP7_DIR)/lib/NLDM
SYNTH_LIBS      := $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                   $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
# The macro library is in ns and must come after the cells, which set ps
SYNTH_MACRO_LIBS := $(ASAP7_LIB_DIR)/fakeram_256x128.lib
SYNTH_LEFS      := $(ASAP7_DIR)/lef/asap7_tech_1x_201209.lef \
                   $(ASAP7_DIR)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
                   $(ASAP7_DIR)/lef/fakeram_256x128.lef
SYNTH_DONT_USE  := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Simulation views of the macros, left out of synthesis
SYNTH_MODELS    ?= rtl/macro/bya_macro.f
SYNTH_BLACKBOX  ?=

# Worst path into each group of registers, or from one group to another
# (FROM>TO): the two stages of the forwarding lookup, the replay log's full
# flag from anywhere, and the path from the signature to that flag that was
# closest to the clock before the log was split
SYNTH_FOCUS     ?= u_store_fifo.u_fwd.hit_s1_q* \
                   u_store_fifo.u_fwd.hit_s1_q*>u_store_fifo.u_fwd.fwd_*_q_o* \
                   u_replay_log.full_q* \
                   u_signature.u_chk.beat_q\[180\]*>u_replay_log.full_q*

SYNTH_ARGS       = -top $(SYNTH_TOP) -f $(RTL_F) $(foreach f,$(SYNTH_SDC),-sdc $(f)) -out $(SYNTH_DIR) \
                   -threads $(SYNTH_THREADS) $(foreach r,$(SYNTH_RESET),-reset $(r)) \
                   $(foreach f,$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS),-lib $(f)) \
                   $(foreach f,$(SYNTH_LEFS),-lef $(f)) \
                   $(foreach p,$(SYNTH_DONT_USE),-dont_use '$(p)') \
                   $(foreach m,$(SYNTH_BLACKBOX),-blackbox $(m)) \
                   $(foreach m,$(SYNTH_MODELS),-models $(m)) \
                   $(foreach p,$(SYNTH_PARAMS),-param $(p)) \
                   $(if $(SYNTH_STAGES),-stages $(SYNTH_STAGES)) \
                   $(foreach p,$(SYNTH_FOCUS),-focus '$(p)')

PNR_DIR         ?= $(BUILD)/pnr
PNR_CONFIG      := syn/config.mk
PNR_TOOL        ?= $(or $(PNR_EXE),laypnr)

# ----------------------------------------------------------------------------
# Block: the lockstep checker (dcls, default), the sensor voter (voter) or
# the current-loop controller (foc)
# ----------------------------------------------------------------------------
# BLOCK=voter and BLOCK=foc point synth, pnr, equiv and gls at the voter or
# the controller, each laid out whole from its own config with no macro.
BLOCK           ?= dcls

ifeq ($(BLOCK),voter)
RTL_F           := rtl/bya_voter.f
SYNTH_TOP       := bya_voter
SYNTH_DIR       := $(BUILD)/voter/syn
SYNTH_SDC       := syn/voter/bya_voter.sdc syn/bya_synth_reset.sdc
SYNTH_MACRO_LIBS :=
SYNTH_MODELS    :=
SYNTH_FOCUS     :=
PNR_CONFIG      := syn/voter/config.mk
else ifeq ($(BLOCK),foc)
RTL_F           := rtl/bya_foc.f
SYNTH_TOP       := bya_foc
SYNTH_DIR       := $(BUILD)/foc/syn
SYNTH_SDC       := syn/foc/bya_foc.sdc syn/bya_synth_reset.sdc
SYNTH_MACRO_LIBS :=
SYNTH_MODELS    :=
SYNTH_FOCUS     :=
PNR_CONFIG      := syn/foc/config.mk
else ifneq ($(BLOCK),dcls)
$(error BLOCK must be dcls, voter or foc, not $(BLOCK))
endif

.PHONY: synth

# ============================================================================
# Synthesis and summary
# ============================================================================
# The summary is read from FLOW-040, which times an estimate of the layout,
# and from report_results, which times ideal clocks and wires by fan-out.
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@for f in $(SYNTH_LIBS) $(SYNTH_MACRO_LIBS) $(SYNTH_LEFS) $(RTL_F) $(SYNTH_SDC); do \
	  test -f $$f || { echo "synth: missing $$f"; exit 1; }; \
	done
	@rm -rf $(SYNTH_DIR) && mkdir -p $(SYNTH_DIR)
	@echo "$(SYNTH_TOOL) tools/synth.tcl -top $(SYNTH_TOP) ..."
	@$(SYNTH_TOOL) tools/synth.tcl $(SYNTH_ARGS) > $(SYNTH_DIR)/synth.log 2>&1; rc=$$?; \
	  grep -E '^(ERROR|Warning)' $(SYNTH_DIR)/synth.log; \
	  if [ $$rc != 0 ]; then tail -20 $(SYNTH_DIR)/synth.log; echo "synth: failed (exit $$rc)"; exit 1; fi
	@log=$(SYNTH_DIR)/synth.log; dir=$(SYNTH_DIR); \
	note=$$(grep '^Note: \[FLOW-040\]' $$log); \
	[ -n "$$note" ] || { echo "synth: no FLOW-040 result in $$log"; exit 1; }; \
	cells=$$(echo "$$note" | sed -nE 's/.*\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/\1/p'); \
	regs=$$(echo "$$note"  | sed -nE 's/.*\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/\2/p'); \
	area=$$(echo "$$note"  | sed -nE 's/.*\] ([0-9]+) cells, ([0-9]+) of them registers, area ([0-9.]+);.*/\3/p'); \
	period=$$(echo "$$note" | sed -nE 's/.*the clock of ([0-9.]+) ps is (met with|missed by) .*/\1/p'); \
	spare=$$(echo "$$note" | sed -nE 's/.*is met with ([0-9.]+) ps to spare.*/\1/p'); \
	missed=$$(echo "$$note" | sed -nE 's/.*is missed by ([0-9.]+) ps.*/\1/p'); \
	if [ -n "$$spare" ]; then slack=$$spare; elif [ -n "$$missed" ]; then slack=-$$missed; else slack=""; fi; \
	[ -n "$$cells" ] && [ -n "$$area" ] && [ -n "$$period" ] && [ -n "$$slack" ] \
	  || { echo "synth: FLOW-040 not understood: $$note"; exit 1; }; \
	ideal=$$(awk '$$1 == "worst" && $$2 == "slack" {print $$3}' $$dir/results.txt); \
	tns=$$(awk '$$1 == "total" && $$2 == "negative" {print $$4}' $$dir/results.txt); \
	[ -n "$$ideal" ] || { echo "synth: no worst slack in $$dir/results.txt"; exit 1; }; \
	echo; \
	echo "synth: $(SYNTH_TOP), $$cells cells ($$regs registers), area $$area um2"; \
	echo "synth: worst slack $$slack ps at $$period ps by the layout estimate"; \
	echo "synth: worst slack $$ideal ps, total negative $$tns ps, by ideal clocks before repair"; \
	[ -z "$(SYNTH_BLACKBOX)" ] || echo "synth: black boxes not synthesized: $(SYNTH_BLACKBOX)"; \
	echo; echo "Worst paths by the layout estimate (report_estimate):"; \
	grep '^Path from' $$dir/estimate.txt | sed 's/^Path from /  /'; \
	echo; echo "Worst endpoints by ideal clocks (report_checks):"; \
	head -10 $$dir/endpoints.txt | sed 's/^Endpoint /  /'; \
	echo; echo "Worst path into each focus group (report_checks):"; \
	i=0; for pattern in $(foreach p,$(SYNTH_FOCUS),'$(p)'); do i=$$((i + 1)); \
	  line=$$(grep -m1 '^Endpoint' $$dir/focus_$$i.txt); from=$$(grep -m1 '^Startpoint' $$dir/focus_$$i.txt); \
	  [ -n "$$line" ] || { echo "synth: no path in $$dir/focus_$$i.txt"; exit 1; }; \
	  echo "  $$pattern: $${line#Endpoint }, $${from#Startpoint }"; \
	done; \
	echo; echo "synth: netlist $$dir/$(SYNTH_TOP).v, log $$log"; \
	case "$$slack" in -*) echo "synth: the clock is missed"; exit 1;; esac

.DEFAULT_GOAL := $(SYNTH_SAVED_GOAL)
