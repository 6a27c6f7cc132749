# ============================================================================
# mutants.mk : run the deliberate one-line RTL faults of the table
# ============================================================================

# Leave the default goal to the including Makefile
MUTANT_SAVED_GOAL := $(.DEFAULT_GOAL)

MUTANT_TABLE   ?= dv/mutants/mutants.tsv
MUTANT_WAIVERS := dv/mutants/waivers.txt
# Survivors that no test or proof has closed yet; each is a known issue
MUTANT_OPEN    := dv/mutants/open.txt
# The lockstep checker's units, then the sensor voter's and the current-loop
# controller's
MUTANT_CHECKER_UNITS := stagger signature sync_ctrl store_fifo state_ckpt replay_log recovery
MUTANT_VOTER_UNITS   := capture frame_seq vote drift regs
MUTANT_FOC_UNITS     := foc_capture foc_seq foc_pwm foc_cordic foc_step foc_regs
MUTANT_UNITS         ?= $(MUTANT_CHECKER_UNITS) $(MUTANT_VOTER_UNITS) $(MUTANT_FOC_UNITS)
# Waived rows allowed in each block's whole table
MUTANT_MAX_WAIVED    := 2
# A list of row ids narrows a run to those rows, for example MUTANT_IDS="M07 M21"
MUTANT_IDS     ?=

# Rows run side by side, a row with one test on one job and a row that runs
# a whole list on MUTANT_LIST_JOBS
MUTANT_PARALLEL  ?= $(JOBS)
MUTANT_ROW_JOBS  ?= 1
MUTANT_LIST_JOBS ?= 3

# The simulator runs the mutants; set MUTANT_SIM= to build each with Verilator
MUTANT_SIM     ?= 1
# Benches that Verilator runs even so, for example MUTANT_VL_BENCHES=foc
MUTANT_VL_BENCHES ?=
MUTANT_SIM_ENV  = $(if $(MUTANT_SIM),MUTANT_SIM_RUN='$(call SIM_RUN,{top},{seed})' \
                  MUTANT_SIM_CHECK='$(call SIM_CHECK,{top})')
MUTANT_ENV      = $(MUTANT_SIM_ENV) VERILATOR='$(VERILATOR)' KNOWN=$(KNOWN) \
                  VOTER_KNOWN='$(VOTER_KNOWN)' MUTANT_VOTER_LISTS='$(VOTER_LISTS)' \
                  FOC_KNOWN='$(FOC_KNOWN)' MUTANT_FOC_LISTS='$(FOC_LISTS)' \
                  MUTANT_VL_BENCHES='$(MUTANT_VL_BENCHES)' \
                  MUTANT_VL_BUILD_FLAGS='$(VL_BUILD_FLAGS)' MUTANT_VL_RUN_FLAGS='$(VL_RUN_FLAGS)'

# In a line that also runs make test, each bench's baseline is taken from
# the simulator's run of the same list there instead of being run again.
# The voter's bench is built with four groups, as run.sh builds it.
MUTANT_BASE_LOGS :=
ifneq ($(and $(MUTANT_SIM),$(filter test,$(MAKECMDGOALS))),)
MUTANT_BASE_LOGS := top:$(BUILD)/logs/top_sim $(foreach unit,$(UNITS),$(unit):$(BUILD)/logs/unit_$(unit)_sim) \
                    voter:$(BUILD)/logs/voter_g4_sim
mutants: | test-sim test-voter-sim
endif

.PHONY: mutants mutants-report mutants-locate

# ============================================================================
# Runs and verdict
# ============================================================================
# The baseline of every bench that a chosen row needs runs first, the
# benches side by side. The rows then run MUTANT_PARALLEL at a time, each on
# its own copy. A survivor fails the target unless waivers.txt names it with
# a reason, and a wall-clock time-out fails it too, because it decides nothing.
mutants:
	@test -f $(MUTANT_TABLE) || { echo "mutants: no table $(MUTANT_TABLE)"; exit 1; }
	@rm -rf $(BUILD)/mutants/base_* $(BUILD)/mutants/rows
	@mkdir -p $(BUILD)/mutants/rows
	@ids=$$(awk -F'\t' -v units=" $(MUTANT_UNITS) " '/^M[0-9]+\t/ && index(units, " " $$2 " ") {print $$1}' \
	  $(MUTANT_TABLE)); \
	[ -z "$(MUTANT_IDS)" ] || ids=$$(for id in $$ids; do case " $(MUTANT_IDS) " in *" $$id "*) echo $$id ;; esac; done); \
	[ -n "$$ids" ] || { echo "mutants: no rows for units $(MUTANT_UNITS)"; exit 1; }; \
	benches=$$(for id in $$ids; do dv/mutants/run.sh $$id --bench --table $(MUTANT_TABLE); done | sort -u | grep -v -x none); \
	export $(MUTANT_ENV); rc=0; pids=""; \
	for bench in $$benches; do \
	  from=$$(printf '%s\n' $(MUTANT_BASE_LOGS) | sed -n "s|^$$bench:||p"); \
	  JOBS=$(JOBS) dv/mutants/run.sh base $$bench --build $(BUILD) $${from:+--from $$from} \
	    > $(BUILD)/mutants/rows/base_$$bench.txt 2>&1 & pids="$$pids $$!"; \
	done; \
	for pid in $$pids; do wait $$pid || rc=1; done; \
	cat $(BUILD)/mutants/rows/base_*.txt 2> /dev/null; \
	[ $$rc = 0 ] || { echo "mutants: a baseline could not run"; exit 1; }; \
	for id in $$ids; do \
	  echo "JOBS=$(MUTANT_ROW_JOBS) MUTANT_LIST_JOBS=$(MUTANT_LIST_JOBS) dv/mutants/run.sh $$id --table $(MUTANT_TABLE)" \
	    "--build $(BUILD) > $(BUILD)/mutants/rows/$$id.txt 2>&1 || echo fail > $(BUILD)/mutants/rows/$$id.failed;" \
	    "cat $(BUILD)/mutants/rows/$$id.txt"; \
	done | dv/scripts/run_jobs.sh $(MUTANT_PARALLEL); \
	! ls $(BUILD)/mutants/rows/*.failed > /dev/null 2>&1 || { echo "mutants: a run could not finish"; exit 1; }
	@$(MUTANT_VERDICT)

# Where each row's line stands now; moved and vanished lines are listed
mutants-locate:
	@test -f $(MUTANT_TABLE) || { echo "mutants: no table $(MUTANT_TABLE)"; exit 1; }
	@rm -f $(BUILD)/mutants/moves.txt; rc=0; \
	for id in $$(awk -F'\t' '/^M[0-9]+\t/ {print $$1}' $(MUTANT_TABLE)); do \
	  dv/mutants/run.sh $$id --locate --table $(MUTANT_TABLE) --build $(BUILD) > /dev/null || rc=1; \
	done; \
	if [ -s $(BUILD)/mutants/moves.txt ]; then cat $(BUILD)/mutants/moves.txt; else echo "mutants: every line in place"; fi; \
	! grep -q -E ' (line gone|ambiguous)' $(BUILD)/mutants/moves.txt 2> /dev/null && exit $$rc

# Verdict over the table as it stands, without running anything
mutants-report:
	@$(MUTANT_VERDICT)

MUTANT_VERDICT = awk -F'\t' -v units=" $(MUTANT_UNITS) " -v max=$(MUTANT_MAX_WAIVED) \
	  -v checker=" $(MUTANT_CHECKER_UNITS) " -v voter=" $(MUTANT_VOTER_UNITS) " -v foc=" $(MUTANT_FOC_UNITS) " ' \
	  function block(unit) { \
	    if (index(checker, " " unit " ")) return "checker"; \
	    if (index(voter, " " unit " ")) return "voter"; \
	    if (index(foc, " " unit " ")) return "controller"; \
	    return "other" } \
	  function line(name, c, n) { \
	    printf "mutants: %s%d rows, %d killed, %d equivalent, %d survived, %d open, %d waived, %d timeout, %d other\n", \
	      name, n, c[name "killed"], c[name "equivalent"], c[name "survived"], c[name "open"], c[name "waived"], \
	      c[name "timeout"], n - c[name "killed"] - c[name "equivalent"] - c[name "survived"] - c[name "open"] - \
	      c[name "waived"] - c[name "timeout"] } \
	  FILENAME != table && NF && $$0 !~ /^\#/ { \
	    split($$0, f, /[ \t]+/); reason = $$0; sub(/^[^ \t]+[ \t]+/, "", reason); \
	    if (reason == $$0 || reason == "") { print "mutants: entry without a reason: " $$0; bad = 1 } \
	    if (FILENAME == open) opened[f[1]] = 1; else waived[f[1]] = 1; next } \
	  FILENAME == table && /^M[0-9]+\t/ && index(units, " " $$2 " ") { \
	    result = $$9; name = block($$2); \
	    if (($$1 in waived || $$1 in opened) && (result == "killed" || result == "equivalent")) { \
	      print "mutants: " $$1 " is " result " but still listed as a survivor"; bad = 1 } \
	    if (result == "survived" && ($$1 in waived)) { result = "waived"; nwaived[name]++ } \
	    if (result == "survived" && ($$1 in opened)) { result = "open"; print "mutants: " $$1 " survived, open (known issue)" } \
	    count[result]++; count[name ": " result]++; rows++; brows[name]++; \
	    if (result != "killed" && result != "waived" && result != "equivalent" && result != "open") { print "mutants: " $$1 " " $$2 " " $$4 ":" $$5 " " (result == "" ? "not run" : result); bad = 1 } } \
	  END { \
	    split("checker voter controller other", order, " "); \
	    for (k = 1; k <= 4; k++) { name = order[k]; if (!(name in brows)) continue; \
	      line(name ": ", count, brows[name]); \
	      if (nwaived[name] > max) { print "mutants: " name " has more than " max " waived"; bad = 1 } } \
	    line("", count, rows); \
	    if (rows == 0) { print "mutants: no rows left to judge"; bad = 1 } \
	    exit bad }' table=$(MUTANT_TABLE) open=$(MUTANT_OPEN) $(wildcard $(MUTANT_WAIVERS) $(MUTANT_OPEN)) $(MUTANT_TABLE)

.DEFAULT_GOAL := $(MUTANT_SAVED_GOAL)
