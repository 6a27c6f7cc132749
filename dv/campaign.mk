# ============================================================================
# campaign.mk : extra seeds of the random fault campaign
# ============================================================================

# `make test SEEDS=N` adds N campaign seeds, from SEEDS_FROM on, to the
# top-level lists that the test target runs on both simulators.
SEEDS         ?=
ifeq ($(origin SEEDS_FROM),undefined)
SEEDS_FROM    := $(shell date +%s)
endif
CAMPAIGN_LIST := $(BUILD)/campaign_seeds.list

.PHONY: test-campaign campaign-seeds-force

ifneq ($(strip $(SEEDS)),)
TOP_LISTS += $(CAMPAIGN_LIST)
endif

$(CAMPAIGN_LIST): campaign-seeds-force
	@mkdir -p $(BUILD)
	@echo "# campaign seeds $(SEEDS_FROM) on" > $@
	@for i in $$(seq 0 $$(( $(or $(SEEDS),0) - 1 ))); do \
	  echo "campaign $$(( $(SEEDS_FROM) + i ))" >> $@; \
	done

# Campaign alone, on Verilator: the fixed seeds and any extra ones
test-campaign: test-build-top $(if $(strip $(SEEDS)),$(CAMPAIGN_LIST))
	@cat dv/tests/top_tests_campaign.list $(if $(strip $(SEEDS)),$(CAMPAIGN_LIST)) \
	  > $(BUILD)/campaign_run.list
	dv/scripts/run_tests.sh campaign-verilator $(BUILD)/campaign_run.list $(KNOWN) \
	  $(BUILD)/logs/campaign_vl $(JOBS) \
	  "$(BUILD)/vl/bya_tb/Vbya_tb +TEST={test} +SEED={seed} $(VL_RUN_FLAGS)"
