# ============================================================================
# voter.mk : lint, elaboration and tests of the sensor voter
# ============================================================================

VOTER_TOP        := bya_voter
VOTER_RTL_F      := rtl/bya_voter.f
VOTER_CHK_F      := rtl/bya_voter_chk.f
VOTER_TB_F       := dv/voter/tb/bya_voter_tb.f
VOTER_LISTS      := dv/voter/tests.list dv/voter/directed.list dv/voter/cover.list
# Tests too long for every run; make test-voter-long runs them
VOTER_LONG_LIST  := dv/voter/long.list
VOTER_LONG_TICKS := 400000000000
VOTER_LONG_WALL  := 3600
VOTER_KNOWN      := dv/voter/known_failures.list
VOTER_GROUPS     := 4 8
VOTER_RANDOM     := random_vote random_drift random_stale random_apb random_internal \
                    random_sources random_reset random_faults
VOTER_TESTS      := $(BUILD)/voter/tests.list
VOTER_SEEDS_LIST := $(BUILD)/voter/seeds.list
VOTER_VL_DIR     := $(BUILD)/vl/voter
VOTER_HEADER     := sw/bya_voter_regs.h
VOTER_HEADER_DIR := $(BUILD)/voter/header
CC               ?= cc

# The sizes build and run side by side, each on half of JOBS, rounded up
VOTER_SIZE_JOBS  := $(shell echo $$(( ($(JOBS) + 1) / 2 )))

# `make test-voter SEEDS=N` adds N seeds of every random test, from
# SEEDS_FROM on.
SEEDS            ?=
ifeq ($(origin SEEDS_FROM),undefined)
SEEDS_FROM       := $(shell date +%s)
endif

.PHONY: lint-voter elab-voter test-voter test-voter-build test-voter-vl test-voter-sim \
        test-voter-header test-voter-long voter-seeds-force

# The header check is a part of the CI goals beside the voter's lists
TEST_PARTS       += test-voter-header

# Runs a command once per size in the background, each with its output in
# a file, and prints the outputs in size order once all have ended. The
# command sees the size as $$groups. Fails when any size failed.
define VOTER_EACH_SIZE
pids=""; \
for groups in $(VOTER_GROUPS); do \
  ( $(1) ) > $(BUILD)/voter/$(2)_g$$groups.txt 2>&1 & pids="$$pids $$!"; \
done; \
rc=0; \
for pid in $$pids; do wait $$pid || rc=1; done; \
for groups in $(VOTER_GROUPS); do cat $(BUILD)/voter/$(2)_g$$groups.txt; done; \
exit $$rc
endef

# ============================================================================
# Lint
# ============================================================================
lint-voter:
	@set -e; for groups in $(VOTER_GROUPS); do \
	  echo "lint-voter GROUPS=$$groups"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/bya_waivers.vlt -f $(VOTER_RTL_F) \
	    --top-module $(VOTER_TOP) -GGROUPS=$$groups; \
	  $(VERILATOR) --lint-only -Wall rtl/lint/bya_waivers.vlt -f $(VOTER_RTL_F) -f $(VOTER_CHK_F) \
	    --top-module $(VOTER_TOP) -GGROUPS=$$groups; \
	  $(SLANG) -f $(VOTER_RTL_F) --top $(VOTER_TOP) -G GROUPS=$$groups -Weverything \
	    $(SLANG_WAIVE) -Werror; \
	  $(SLANG) -f $(VOTER_RTL_F) -f $(VOTER_CHK_F) --top $(VOTER_TOP) -G GROUPS=$$groups \
	    -Weverything $(SLANG_WAIVE) -Werror; \
	done

# ============================================================================
# Elaboration check
# ============================================================================
elab-voter:
	@mkdir -p $(BUILD)/elab
	$(call ELAB_RUN,$(VOTER_TOP)) -f $(VOTER_RTL_F) > $(BUILD)/elab/voter.log 2>&1; rc=$$?; \
	  cat $(BUILD)/elab/voter.log; exit $$rc

# ============================================================================
# Tests
# ============================================================================
$(VOTER_SEEDS_LIST): voter-seeds-force
	@mkdir -p $(dir $@)
	@echo "# extra seeds $(SEEDS_FROM) on" > $@
	@for i in $$(seq 0 $$(( $(or $(SEEDS),0) - 1 ))); do \
	  for test in $(VOTER_RANDOM); do echo "$$test $$(( $(SEEDS_FROM) + i ))" >> $@; done; \
	done

$(VOTER_TESTS): $(VOTER_LISTS) $(VOTER_SEEDS_LIST)
	@mkdir -p $(dir $@)
	cat $(VOTER_LISTS) $(VOTER_SEEDS_LIST) > $@

test-voter-build:
	@mkdir -p $(VOTER_VL_DIR) $(BUILD)/voter
	@$(call VOTER_EACH_SIZE,\
	  echo "$(VERILATOR) voter testbench GROUPS=$$groups"; \
	  $(VERILATOR) $(VL_BUILD_FLAGS) --build-jobs $(VOTER_SIZE_JOBS) \
	    --Mdir $(VOTER_VL_DIR)/g$$groups -o Vbya_voter_tb \
	    --top-module bya_voter_tb +define+BYA_VOTER_GROUPS=$$groups \
	    -f $(VOTER_RTL_F) -f $(VOTER_CHK_F) -f $(VOTER_TB_F) \
	    > $(VOTER_VL_DIR)/g$$groups.log 2>&1 || { tail -40 $(VOTER_VL_DIR)/g$$groups.log; exit 1; },build)

# Verilator from a random start state
test-voter-vl: test-voter-build $(VOTER_TESTS)
	@$(call VOTER_EACH_SIZE,\
	  dv/scripts/run_tests.sh voter-g$$groups-verilator $(VOTER_TESTS) $(VOTER_KNOWN) \
	    $(BUILD)/logs/voter_g$${groups}_vl $(VOTER_SIZE_JOBS) \
	    "$(VOTER_VL_DIR)/g$$groups/Vbya_voter_tb +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)",run_vl)

# The simulator from X
test-voter-sim: $(VOTER_TESTS)
	@$(call VOTER_EACH_SIZE,\
	  dv/scripts/run_tests.sh voter-g$$groups-$(SIM_NAME) $(VOTER_TESTS) $(VOTER_KNOWN) \
	    $(BUILD)/logs/voter_g$${groups}_sim $(VOTER_SIZE_JOBS) \
	    "$(call SIM_RUN,bya_voter_tb,{seed}) +define+BYA_VOTER_GROUPS=$$groups -f $(VOTER_RTL_F) \
	     -f $(VOTER_CHK_F) -f $(VOTER_TB_F) +TEST={test} +SEED={seed}",run_sim)

# The C register header against the testbench's map: the header_map test
# prints one C statement per value, which are compiled with the header. A
# header macro that the map does not name fails as well.
test-voter-header: test-voter-build
	@command -v $(CC) > /dev/null || { echo "test-voter-header: no C compiler $(CC)"; exit 1; }
	@rc=0; \
	for groups in $(VOTER_GROUPS); do \
	  dir=$(VOTER_HEADER_DIR)/g$$groups; rm -rf $$dir; mkdir -p $$dir; \
	  $(VOTER_VL_DIR)/g$$groups/Vbya_voter_tb +TEST=header_map +SEED=1 $(subst {seed},1,$(VL_RUN_FLAGS)) \
	    > $$dir/header_map.log 2>&1; \
	  grep -q '^TEST PASSED: header_map$$' $$dir/header_map.log \
	    || { tail -20 $$dir/header_map.log; echo "test-voter-header: header_map failed at GROUPS=$$groups"; rc=1; continue; }; \
	  grep '^HEADER_CHECK(' $$dir/header_map.log | sed 's/$$/;/' > $$dir/header_map.inc; \
	  $(CC) -std=c99 -Wall -Wextra -Werror -I$(dir $(VOTER_HEADER)) -I$$dir -o $$dir/header_check \
	    dv/voter/header_check.c || { echo "test-voter-header: the check does not compile"; rc=1; continue; }; \
	  $$dir/header_check || rc=1; \
	  $(CC) -dM -E $(VOTER_HEADER) | awk '$$2 ~ /^BYA_VOTER_/ && $$2 !~ /_H$$/ {sub(/\(.*/, "", $$2); print $$2}' \
	    | sort -u > $$dir/header_names.txt; \
	  sed 's/^HEADER_CHECK(\([A-Z0-9_]*\).*/\1/' $$dir/header_map.inc | sort -u > $$dir/map_names.txt; \
	  missing=$$(comm -23 $$dir/header_names.txt $$dir/map_names.txt); \
	  [ -s $$dir/header_names.txt ] || { echo "test-voter-header: no macro read from $(VOTER_HEADER)"; rc=1; }; \
	  [ -z "$$missing" ] || { echo "test-voter-header: not in the map at GROUPS=$$groups:" $$missing; rc=1; }; \
	done; \
	[ $$rc = 0 ] && echo "test-voter-header: PASS" || echo "test-voter-header: FAIL"; \
	exit $$rc

test-voter:
	@rc=0; \
	$(MAKE) --no-print-directory test-voter-vl || rc=1; \
	$(MAKE) --no-print-directory test-voter-header || rc=1; \
	$(MAKE) --no-print-directory test-voter-sim || rc=1; \
	exit $$rc

# One frame of the longest period is 2^24 cycles, about 168 ms of simulated
# time, so these runs get a larger limit and are left out of make test.
test-voter-long: SIM_TIMEOUT_TICKS = $(VOTER_LONG_TICKS)
test-voter-long: test-voter-build
	@rc=0; \
	( $(call VOTER_EACH_SIZE,\
	  TEST_WALL_LIMIT=$(VOTER_LONG_WALL) dv/scripts/run_tests.sh voter-long-g$$groups-verilator \
	    $(VOTER_LONG_LIST) $(VOTER_KNOWN) $(BUILD)/logs/voter_long_g$${groups}_vl $(VOTER_SIZE_JOBS) \
	    "$(VOTER_VL_DIR)/g$$groups/Vbya_voter_tb +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)",long_vl) ) || rc=1; \
	( $(call VOTER_EACH_SIZE,\
	  TEST_WALL_LIMIT=$(VOTER_LONG_WALL) dv/scripts/run_tests.sh voter-long-g$$groups-$(SIM_NAME) \
	    $(VOTER_LONG_LIST) $(VOTER_KNOWN) $(BUILD)/logs/voter_long_g$${groups}_sim $(VOTER_SIZE_JOBS) \
	    "$(call SIM_RUN,bya_voter_tb,{seed}) +define+BYA_VOTER_GROUPS=$$groups -f $(VOTER_RTL_F) \
	     -f $(VOTER_CHK_F) -f $(VOTER_TB_F) +TEST={test} +SEED={seed}",long_sim) ) || rc=1; \
	exit $$rc
