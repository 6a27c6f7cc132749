# ============================================================================
# formal_voter.mk : SymbiYosys proofs of the sensor voter
# ============================================================================

FORMAL_VOTER_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_VOTER_BUILD   ?= $(abspath $(or $(BUILD),build))/formal_voter
FORMAL_VOTER_TIMEOUT ?= 1200
FORMAL_VOTER_JOBS    ?= 2

# Proof file:task pairs, named from dv/formal
FORMAL_VOTER_TASKS := \
  voter/bya_voter:frame \
  voter/bya_voter:frame2 \
  voter/bya_voter:result \
  voter/bya_voter:latch \
  voter/bya_voter:clear \
  voter/bya_voter:reach \
  voter/bya_voter_vote_value:vote \
  voter/bya_voter_vote_value:vote_full \
  voter/bya_voter_vote_value:deviation

.PHONY: formal-voter

formal-voter:
	@mkdir -p $(FORMAL_VOTER_BUILD)/voter
	@FORMAL_BUILD=$(FORMAL_VOTER_BUILD) $(FORMAL_VOTER_DIR)/../run_formal.sh $(FORMAL_VOTER_TIMEOUT) \
	  $(FORMAL_VOTER_JOBS) $(FORMAL_VOTER_TASKS)
