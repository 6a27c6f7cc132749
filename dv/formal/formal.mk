# ============================================================================
# formal.mk : SymbiYosys proofs of both blocks
# ============================================================================

FORMAL_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_ROOT    := $(abspath $(FORMAL_DIR)/../..)
FORMAL_BUILD   ?= $(FORMAL_ROOT)/build/formal
FORMAL_TIMEOUT ?= 1200
FORMAL_JOBS    ?= 2

# Proof file:task pairs of CI: full proofs and covers
FORMAL_TASKS := \
  bya_stagger:d1 \
  bya_stagger:d2 \
  bya_stagger:d3 \
  bya_store_fifo:order \
  bya_store_fifo:fwd \
  bya_store_fifo:reach \
  bya_replay_log:replay \
  bya_replay_log:reach \
  bya_recovery_regs:regs \
  bya_recovery_regs:reach

# The sensor voter's tasks run in the same pool
include $(FORMAL_DIR)/voter/formal_voter.mk

FORMAL_ALL      = $(FORMAL_TASKS) $(FORMAL_VOTER_TASKS)

# Started first, because each takes several minutes alone
FORMAL_LONG    := bya_replay_log:replay voter/bya_voter_vote_value:vote_full

.PHONY: formal

# Each task runs in its own folder as a job of its own, so that under make -j
# the proofs share the job slots with the test lists. The verdicts are then
# printed in the order of the lists. SymbiYosys is not given the job server,
# because it would hold the induction step of a proof until a further slot
# came free, and that wait counts against the proof's time limit.
formal:
	@for job in $(filter $(FORMAL_LONG),$(FORMAL_ALL)) $(filter-out $(FORMAL_LONG),$(FORMAL_ALL)); do \
	  name=$$(echo $$job | tr ':/' '__'); \
	  mkdir -p $(FORMAL_BUILD)/$$name/voter; \
	  echo "MAKEFLAGS= FORMAL_BUILD=$(FORMAL_BUILD)/$$name $(FORMAL_DIR)/run_formal.sh $(FORMAL_TIMEOUT) 1 $$job" \
	    "> $(FORMAL_BUILD)/$$name.txt 2>&1"; \
	done | $(FORMAL_ROOT)/dv/scripts/run_jobs.sh $(FORMAL_JOBS); \
	for job in $(FORMAL_ALL); do \
	  name=$$(echo $$job | tr ':/' '__'); \
	  grep -m1 -E '^(PASS|FAIL) ' $(FORMAL_BUILD)/$$name.txt 2> /dev/null \
	    || echo "FAIL $${job%%:*} $${job##*:}: no verdict"; \
	done | tee $(FORMAL_BUILD)/summary.txt; \
	passed=$$(grep -c '^PASS' $(FORMAL_BUILD)/summary.txt); \
	failed=$$(grep -c -v '^PASS' $(FORMAL_BUILD)/summary.txt); \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]
