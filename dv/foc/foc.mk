# ============================================================================
# foc.mk : lint, elaboration and tests of the current-loop controller
# ============================================================================

FOC_TOP          := bya_foc
FOC_RTL_F        := rtl/bya_foc.f
FOC_CHK_F        := rtl/bya_foc_chk.f
FOC_TB_F         := dv/foc/tb/bya_foc_tb.f
FOC_LISTS        := dv/foc/tests.list
FOC_KNOWN        := dv/foc/known_failures.list
FOC_LINT_AXES    := 1 2 3 4
FOC_TEST_AXES    := 3 4
FOC_RANDOM       := random_config random_motor random_adc random_trips random_apb random_reset
FOC_TESTS        := $(BUILD)/foc/tests.list
FOC_SEEDS_LIST   := $(BUILD)/foc/seeds.list
FOC_VL_DIR       := $(BUILD)/vl/foc

# `make test-foc SEEDS=N` adds N seeds of every random test, from SEEDS_FROM on.
SEEDS            ?=
ifeq ($(origin SEEDS_FROM),undefined)
SEEDS_FROM       := $(shell date +%s)
endif

.PHONY: lint-foc elab-foc test-foc test-foc-build test-foc-vl test-foc-sim foc-seeds-force

# Parts of the CI goals, run side by side with the other blocks' parts
LINT_PARTS       += lint-foc
ELAB_PARTS       += elab-foc
TEST_PARTS       += test-foc-vl test-foc-sim test-foc-units

# ============================================================================
# Lint
# ============================================================================
lint-foc:
	@set -e; for axes in $(FOC_LINT_AXES); do \
	  echo "lint-foc AXES=$$axes"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/bya_waivers.vlt -f $(FOC_RTL_F) \
	    --top-module $(FOC_TOP) -GAXES=$$axes; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/bya_waivers.vlt -f $(FOC_RTL_F) -f $(FOC_CHK_F) \
	    --top-module $(FOC_TOP) -GAXES=$$axes; \
	  $(SLANG) -f $(FOC_RTL_F) --top $(FOC_TOP) -G AXES=$$axes -Weverything \
	    $(SLANG_WAIVE) -Werror; \
	  $(SLANG) -f $(FOC_RTL_F) -f $(FOC_CHK_F) --top $(FOC_TOP) -G AXES=$$axes \
	    -Weverything $(SLANG_WAIVE) -Werror; \
	done

# ============================================================================
# Elaboration check
# ============================================================================
elab-foc:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(FOC_TOP)) -f $(FOC_RTL_F) > $(BUILD)/elab/foc.log 2>&1; rc=$$?; \
	  cat $(BUILD)/elab/foc.log; exit $$rc

# ============================================================================
# Tests
# ============================================================================
$(FOC_SEEDS_LIST): foc-seeds-force
	@mkdir -p $(dir $@)
	@echo "# extra seeds $(SEEDS_FROM) on" > $@
	@for i in $$(seq 0 $$(( $(or $(SEEDS),0) - 1 ))); do \
	  for test in $(FOC_RANDOM); do echo "$$test $$(( $(SEEDS_FROM) + i ))" >> $@; done; \
	done

$(FOC_TESTS): $(FOC_LISTS) $(FOC_SEEDS_LIST)
	@mkdir -p $(dir $@)
	cat $(FOC_LISTS) $(FOC_SEEDS_LIST) > $@

# Each size is a build and two lists of its own, so that make runs them side
# by side with the other parts of the CI goals
FOC_SIZE_BUILDS  := $(FOC_TEST_AXES:%=test-foc-build-a%)
FOC_SIZE_VL      := $(FOC_TEST_AXES:%=test-foc-vl-a%)
FOC_SIZE_SIM     := $(FOC_TEST_AXES:%=test-foc-sim-a%)

.PHONY: $(FOC_SIZE_BUILDS) $(FOC_SIZE_VL) $(FOC_SIZE_SIM)

test-foc-build: $(FOC_SIZE_BUILDS)

$(FOC_SIZE_BUILDS): test-foc-build-a%:
	@mkdir -p $(FOC_VL_DIR)
	@echo "$(VERILATOR) controller testbench AXES=$*"
	@$(VERILATOR) $(VL_BUILD_FLAGS) --Mdir $(FOC_VL_DIR)/a$* -o Vbya_foc_tb --top-module bya_foc_tb \
	  +define+BYA_FOC_AXES=$* -f $(FOC_RTL_F) -f $(FOC_CHK_F) -f $(FOC_TB_F) \
	  > $(FOC_VL_DIR)/a$*.log 2>&1 || { tail -40 $(FOC_VL_DIR)/a$*.log; exit 1; }

# Verilator from a random start state
test-foc-vl: $(FOC_SIZE_VL)

$(FOC_SIZE_VL): test-foc-vl-a%: test-foc-build-a% $(FOC_TESTS)
	@dv/scripts/run_tests.sh foc-a$*-verilator $(FOC_TESTS) $(FOC_KNOWN) $(BUILD)/logs/foc_a$*_vl $(JOBS) \
	  "$(FOC_VL_DIR)/a$*/Vbya_foc_tb +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)"

# The simulator from X; PERIOD 65,535 runs for about 5 ms of simulated time
test-foc-sim: $(FOC_SIZE_SIM)

$(FOC_SIZE_SIM): SIM_TIMEOUT_TICKS = 20000000000
$(FOC_SIZE_SIM): test-foc-sim-a%: $(FOC_TESTS)
	@dv/scripts/run_tests.sh foc-a$*-$(SIM_NAME) $(FOC_TESTS) $(FOC_KNOWN) $(BUILD)/logs/foc_a$*_sim $(JOBS) \
	  "$(call SIM_RUN,bya_foc_tb,{seed}) +define+BYA_FOC_AXES=$* -f $(FOC_RTL_F) \
	   -f $(FOC_CHK_F) -f $(FOC_TB_F) +TEST={test} +SEED={seed}"

# ----------------------------------------------------------------------------
# Unit benches and the model's self-test
# ----------------------------------------------------------------------------
# Each bench builds from a file list of its own, which names the RTL it needs
FOC_BENCHES        := cordic pwm model
FOC_BENCH_F_cordic := dv/foc/unit/cordic/tb.f
FOC_BENCH_F_pwm    := dv/foc/unit/pwm/tb.f
FOC_BENCH_F_model  := dv/foc/tb/bya_foc_ref_selftest.f
FOC_BENCH_TOP_cordic := bya_foc_cordic_tb
FOC_BENCH_TOP_pwm    := bya_foc_pwm_tb
FOC_BENCH_TOP_model  := bya_foc_ref_selftest
FOC_BENCH_LIST_cordic := dv/foc/unit/cordic/tests.list
FOC_BENCH_LIST_pwm    := dv/foc/unit/pwm/tests.list
FOC_BENCH_LIST_model  := dv/foc/selftest.list

.PHONY: test-foc-units $(FOC_BENCHES:%=test-foc-build-%) $(FOC_BENCHES:%=test-foc-vl-%) \
        $(FOC_BENCHES:%=test-foc-sim-%)

$(FOC_BENCHES:%=test-foc-build-%): test-foc-build-%:
	@mkdir -p $(FOC_VL_DIR)
	@echo "$(VERILATOR) controller bench $*"
	@$(VERILATOR) $(VL_BUILD_FLAGS) --Mdir $(FOC_VL_DIR)/$* -o V$(FOC_BENCH_TOP_$*) \
	  --top-module $(FOC_BENCH_TOP_$*) -f $(FOC_BENCH_F_$*) \
	  > $(FOC_VL_DIR)/$*.log 2>&1 || { tail -40 $(FOC_VL_DIR)/$*.log; exit 1; }

$(FOC_BENCHES:%=test-foc-vl-%): test-foc-vl-%: test-foc-build-%
	@dv/scripts/run_tests.sh foc-$*-verilator $(FOC_BENCH_LIST_$*) $(FOC_KNOWN) \
	  $(BUILD)/logs/foc_$*_vl $(JOBS) \
	  "$(FOC_VL_DIR)/$*/V$(FOC_BENCH_TOP_$*) +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)"

$(FOC_BENCHES:%=test-foc-sim-%): test-foc-sim-%:
	@dv/scripts/run_tests.sh foc-$*-$(SIM_NAME) $(FOC_BENCH_LIST_$*) $(FOC_KNOWN) \
	  $(BUILD)/logs/foc_$*_sim $(JOBS) \
	  "$(call SIM_RUN,$(FOC_BENCH_TOP_$*),{seed}) -f $(FOC_BENCH_F_$*) +TEST={test} +SEED={seed}"

test-foc-units: $(FOC_BENCHES:%=test-foc-vl-%) $(FOC_BENCHES:%=test-foc-sim-%)

test-foc:
	@rc=0; \
	$(MAKE) --no-print-directory test-foc-vl || rc=1; \
	$(MAKE) --no-print-directory test-foc-sim || rc=1; \
	$(MAKE) --no-print-directory test-foc-units || rc=1; \
	exit $$rc
