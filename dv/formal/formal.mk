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
  bya_replay_log:reach

# The sensor voter's tasks run in the same pool
include $(FORMAL_DIR)/voter/formal_voter.mk

.PHONY: formal

formal:
	@mkdir -p $(FORMAL_BUILD)/voter
	@FORMAL_BUILD=$(FORMAL_BUILD) $(FORMAL_DIR)/run_formal.sh $(FORMAL_TIMEOUT) $(FORMAL_JOBS) \
	  $(FORMAL_TASKS) $(FORMAL_VOTER_TASKS)
