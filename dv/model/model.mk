# ============================================================================
# model.mk : Murphi models of the epoch protocol and load path
# ============================================================================

MODEL_DIR   := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_ROOT  := $(abspath $(MODEL_DIR)/../..)
MODEL_BUILD ?= $(MODEL_ROOT)/build/model

.PHONY: model model-epoch model-loadpath model-switches

model: model-epoch model-loadpath model-switches

model-epoch:
	$(MODEL_DIR)/run_model.sh $(MODEL_DIR)/bya_epoch.m $(MODEL_BUILD)

model-loadpath:
	$(MODEL_DIR)/run_model.sh $(MODEL_DIR)/bya_loadpath.m $(MODEL_BUILD)

# Each design rule switched off in a copy must bring back its counterexample
model-switches:
	@fail=0; \
	while IFS='	' read -r file switch message; do \
	  case "$$file" in '#'*) continue ;; esac; \
	  $(MODEL_DIR)/run_model.sh $(MODEL_DIR)/$$file $(MODEL_BUILD) $$switch "$$message" || fail=1; \
	done < $(MODEL_DIR)/switches.tsv; \
	exit $$fail
