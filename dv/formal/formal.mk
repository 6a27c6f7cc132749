# ============================================================================
# formal.mk : SymbiYosys proofs of the stagger line, store FIFO and log
# ============================================================================

FORMAL_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_ROOT    := $(abspath $(FORMAL_DIR)/../..)
FORMAL_BUILD   ?= $(FORMAL_ROOT)/build/formal
FORMAL_TIMEOUT ?= 1200
FORMAL_FULL_TIMEOUT ?= 3600
FORMAL_JOBS    ?= 2
# Induction depth of the second engine that formal-full tries
FORMAL_KIND_DEPTH ?= 24

# Proof file:task pairs of CI: full proofs, bounded proofs and covers
FORMAL_TASKS := \
  bya_stagger:d1 \
  bya_stagger:d2 \
  bya_stagger:d3 \
  bya_store_fifo:order \
  bya_store_fifo:fwd \
  bya_store_fifo:reach \
  bya_replay_log:replay_bmc3 \
  bya_replay_log:reach

# Full proofs still undecided within the CI time limit. formal-full tries
# each one with the engine of its file and with k-induction.
FORMAL_FULL_TASKS := \
  bya_replay_log:replay

.PHONY: formal formal-full

formal:
	@FORMAL_BUILD=$(FORMAL_BUILD) $(FORMAL_DIR)/run_formal.sh ci $(FORMAL_TIMEOUT) $(FORMAL_JOBS) \
	  $(FORMAL_KIND_DEPTH) $(FORMAL_TASKS)

formal-full:
	@FORMAL_BUILD=$(FORMAL_BUILD) $(FORMAL_DIR)/run_formal.sh full $(FORMAL_FULL_TIMEOUT) $(FORMAL_JOBS) \
	  $(FORMAL_KIND_DEPTH) $(FORMAL_FULL_TASKS)
