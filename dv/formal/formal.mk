# ============================================================================
# formal.mk : SymbiYosys proofs of the stagger line, store FIFO and log
# ============================================================================

FORMAL_DIR     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
FORMAL_ROOT    := $(abspath $(FORMAL_DIR)/../..)
FORMAL_BUILD   ?= $(FORMAL_ROOT)/build/formal
FORMAL_TIMEOUT ?= 900
FORMAL_FULL_TIMEOUT ?= 3600

# proof file:task pairs, full proofs first, then bounded proofs and covers
FORMAL_TASKS := \
  bya_stagger:d1 \
  bya_stagger:d2 \
  bya_stagger:d3 \
  bya_store_fifo:order_bmc3 \
  bya_store_fifo:fwd_bmc3 \
  bya_store_fifo:reach \
  bya_replay_log:replay_bmc3 \
  bya_replay_log:reach

# Full proofs that have not yet been decided within the time limit
FORMAL_FULL_TASKS := \
  bya_store_fifo:order \
  bya_store_fifo:fwd \
  bya_replay_log:replay

.PHONY: formal formal-full

formal:
	@$(call formal_run,$(FORMAL_TASKS),$(FORMAL_TIMEOUT))

formal-full:
	@$(call formal_run,$(FORMAL_FULL_TASKS),$(FORMAL_FULL_TIMEOUT))

# An error, an unknown result or a time-out counts as a failure
define formal_run
mkdir -p $(FORMAL_BUILD); \
pass=0; fail=0; \
for job in $(1); do \
  file=$${job%%:*}; task=$${job##*:}; \
  log=$(FORMAL_BUILD)/$${file}_$${task}.out; \
  if (cd $(FORMAL_DIR) && timeout $(2) sby -f --prefix $(FORMAL_BUILD)/$$file $$file.sby $$task) > $$log 2>&1; then \
    pass=$$((pass + 1)); echo "PASS $$file $$task ($$(grep 'Elapsed clock time' $$log | tail -1 | sed 's/.*(\([0-9]*\))$$/\1/') s)"; \
  else \
    fail=$$((fail + 1)); echo "FAIL $$file $$task: $$(grep -E 'DONE|failed assertion' $$log | tail -2 | tr '\n' ' ')"; \
  fi; \
done; \
echo "$$pass passed, $$fail failed"; \
test $$fail -eq 0
endef
