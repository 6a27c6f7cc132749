# ============================================================================
# coverage.mk : line and branch coverage of the RTL in Verilator
# ============================================================================

# Leave the default goal to the including Makefile
COV_SAVED_GOAL := $(.DEFAULT_GOAL)

COV_DIR         ?= $(BUILD)/cov
COV_MIN         ?= 90
COV_WAIVERS     := dv/coverage_waivers.txt
COV_RTL_PREFIX  := rtl/
COV_SKIP_PREFIX := rtl/chk/
VERILATOR_COV   ?= verilator_coverage
DIGEST_LOGS     ?= $(BUILD)/logs/top_vl

# Verilator 5.052 has no separate branch switch: --coverage-line records
# every if, else, case item and ?: arm as a branch point of its own.
COV_BUILD_FLAGS  = $(VL_BUILD_FLAGS) --coverage-line
COV_RUN_FLAGS    = $(VL_RUN_FLAGS) +verilator+coverage+file+$(COV_DIR)/dat/$(1)/{test}_{seed}.dat

COV_RUNS         = top $(UNITS:%=unit_%)

.PHONY: coverage coverage-build coverage-build-top coverage-run-top coverage-dcls \
        coverage-points coverage-digests \
        $(UNITS:%=coverage-build-unit-%) $(UNITS:%=coverage-run-unit-%)

# ============================================================================
# Builds
# ============================================================================
coverage-build: coverage-build-top $(UNITS:%=coverage-build-unit-%)

coverage-build-top:
	@mkdir -p $(COV_DIR)/vl
	@echo "$(VERILATOR) coverage build bya_tb"
	@$(VERILATOR) $(COV_BUILD_FLAGS) --Mdir $(COV_DIR)/vl/bya_tb -o Vbya_tb --top-module bya_tb \
	  -f $(RTL_F) -f $(CHK_F) -f $(TB_F) > $(COV_DIR)/vl/bya_tb.log 2>&1 \
	  || { tail -40 $(COV_DIR)/vl/bya_tb.log; exit 1; }

$(UNITS:%=coverage-build-unit-%): coverage-build-unit-%:
	@mkdir -p $(COV_DIR)/vl
	@echo "$(VERILATOR) coverage build unit $*"
	@$(VERILATOR) $(COV_BUILD_FLAGS) --Mdir $(COV_DIR)/vl/bya_$*_tb -o Vbya_$*_tb \
	  --top-module bya_$*_tb -f $(RTL_F) -f $(CHK_F) -f dv/unit/$*/tb.f \
	  > $(COV_DIR)/vl/bya_$*_tb.log 2>&1 || { tail -40 $(COV_DIR)/vl/bya_$*_tb.log; exit 1; }

# ============================================================================
# Runs
# ============================================================================
# Only runs that passed count. A missing test list fails. The runners'
# totals are printed behind a prefix, so that the totals of CI count every
# test once.
coverage-run-top: coverage-build-top $(TOP_TESTS)
	@rm -rf $(COV_DIR)/dat/top $(COV_DIR)/logs/top $(COV_DIR)/runs/top.txt
	@mkdir -p $(COV_DIR)/dat/top $(COV_DIR)/runs
	@dv/scripts/run_tests.sh cov-top $(TOP_TESTS) $(KNOWN) $(COV_DIR)/logs/top $(JOBS) \
	  "$(COV_DIR)/vl/bya_tb/Vbya_tb +TEST={test} +SEED={seed} $(call COV_RUN_FLAGS,top)" \
	  > $(COV_DIR)/runs/top.txt; \
	echo "coverage: $$(tail -1 $(COV_DIR)/runs/top.txt)"; \
	! grep -q 'is missing or empty' $(COV_DIR)/runs/top.txt

$(UNITS:%=coverage-run-unit-%): coverage-run-unit-%: coverage-build-unit-%
	@rm -rf $(COV_DIR)/dat/unit_$* $(COV_DIR)/logs/unit_$* $(COV_DIR)/runs/unit_$*.txt
	@mkdir -p $(COV_DIR)/dat/unit_$* $(COV_DIR)/runs
	@dv/scripts/run_tests.sh cov-unit-$* dv/unit/$*/tests.list $(KNOWN) $(COV_DIR)/logs/unit_$* $(JOBS) \
	  "$(COV_DIR)/vl/bya_$*_tb/Vbya_$*_tb +TEST={test} +SEED={seed} $(call COV_RUN_FLAGS,unit_$*)" \
	  > $(COV_DIR)/runs/unit_$*.txt; \
	echo "coverage: $$(tail -1 $(COV_DIR)/runs/unit_$*.txt)"; \
	! grep -q 'is missing or empty' $(COV_DIR)/runs/unit_$*.txt

# ============================================================================
# Merge and report
# ============================================================================
# The digests are compared with the logs of make test, so in a line that
# runs both, the report waits for the top-level list.
ifneq ($(filter test test-top,$(MAKECMDGOALS)),)
coverage-dcls: | test-top
endif

coverage-dcls: coverage-run-top $(UNITS:%=coverage-run-unit-%) $(TOP_TESTS)
	@files=""; \
	for name in $(COV_RUNS); do \
	  while read -r _ verdict test _ seed _; do \
	    [ "$$verdict" = PASS ] && files="$$files $(COV_DIR)/dat/$$name/$${test}_$${seed}.dat"; \
	  done < <(grep -E '^cov-[A-Za-z0-9_-]+ PASS ' $(COV_DIR)/runs/$$name.txt); \
	done; \
	[ -n "$$files" ] || { echo "coverage: no passing run to merge"; exit 1; }; \
	for f in $$files; do test -s $$f || { echo "coverage: missing $$f"; exit 1; }; done; \
	$(VERILATOR_COV) --write $(COV_DIR)/merged.dat $$files > $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; exit 1; }; \
	$(VERILATOR_COV) --write-info $(COV_DIR)/merged.info $(COV_DIR)/merged.dat >> $(COV_DIR)/merge.log 2>&1 \
	  || { cat $(COV_DIR)/merge.log; exit 1; }; \
	rm -rf $(COV_DIR)/annotated; \
	$(VERILATOR_COV) --annotate $(COV_DIR)/annotated --annotate-min 1 $(COV_DIR)/merged.dat \
	  >> $(COV_DIR)/merge.log 2>&1 || { cat $(COV_DIR)/merge.log; exit 1; }
	@rc=0; \
	python3 -c "$$COVERAGE_SUMMARY" $(COV_DIR)/merged.info $(COV_WAIVERS) $(COV_RTL_PREFIX) \
	  $(COV_SKIP_PREFIX) $(COV_MIN) | tee $(COV_DIR)/summary.txt; [ $${PIPESTATUS[0]} = 0 ] || rc=1; \
	python3 -c "$$COVER_POINT_SUMMARY" $(COV_WAIVERS) $(COV_DIR)/runs/top.txt $(COV_DIR)/logs/top \
	  | tee $(COV_DIR)/cover_points.txt; [ $${PIPESTATUS[0]} = 0 ] || rc=1; \
	python3 -c "$$DIGEST_COMPARE" $(TOP_TESTS) $(DIGEST_LOGS) $(COV_DIR)/logs/top \
	  | tee $(COV_DIR)/digests.txt; [ $${PIPESTATUS[0]} = 0 ] || rc=1; \
	exit $$rc

# Cover points of the test plan alone, from the logs of the last run
coverage-points:
	@python3 -c "$$COVER_POINT_SUMMARY" $(COV_WAIVERS) $(COV_DIR)/runs/top.txt $(COV_DIR)/logs/top

# Port digests of the last coverage run against the test build's logs
coverage-digests: $(TOP_TESTS)
	@python3 -c "$$DIGEST_COMPARE" $(TOP_TESTS) $(DIGEST_LOGS) $(COV_DIR)/logs/top

# ----------------------------------------------------------------------------
# Summary of the lcov data, RTL files only
# ----------------------------------------------------------------------------
define COVERAGE_SUMMARY
import os, re, sys

info, waiver_file, prefix, skip, minimum = sys.argv[1:6]
minimum = float(minimum)
root = os.getcwd() + os.sep

# Waivers: file, line or range, reason
waivers = []
problems = []
if os.path.exists(waiver_file):
    for number, text in enumerate(open(waiver_file), 1):
        text = text.strip()
        if not text or text.startswith("#") or text.startswith("cover "):
            continue
        fields = text.split(None, 2)
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", fields[1]) if len(fields) > 1 else None
        if len(fields) < 3 or not match:
            problems.append("%s:%d: needs file, line or range, and a reason" % (waiver_file, number))
            continue
        first = int(match.group(1))
        last = int(match.group(2) or first)
        waivers.append([fields[0], first, last, fields[2], 0])
else:
    problems.append("%s is missing" % waiver_file)

# Line (DA) and branch (BRDA) records
files = {}
current = None
for text in open(info):
    text = text.strip()
    if text.startswith("SF:"):
        path = text[3:]
        if path.startswith(root):
            path = path[len(root):]
        current = None
        if path.startswith(prefix) and not path.startswith(skip):
            current = files.setdefault(path, {"lines": {}, "branches": {}})
    elif current is None:
        continue
    elif text.startswith("DA:"):
        line, count = text[3:].split(",")[:2]
        current["lines"][int(line)] = current["lines"].get(int(line), 0) + int(count)
    elif text.startswith("BRDA:"):
        line, block, arm, count = text[5:].split(",")
        key = (int(line), block, arm)
        hits = 0 if count == "-" else int(count)
        current["branches"][key] = current["branches"].get(key, 0) + hits

def waived(path, line):
    for waiver in waivers:
        if waiver[0] == path and waiver[1] <= line <= waiver[2]:
            waiver[4] += 1
            return True
    return False

totals = [0, 0, 0, 0, 0]
rows = []
for path in sorted(files):
    data = files[path]
    lines = [(n, c) for n, c in data["lines"].items() if not waived(path, n)]
    branches = [(k, c) for k, c in data["branches"].items() if not waived(path, k[0])]
    skipped = len(data["lines"]) - len(lines) + len(data["branches"]) - len(branches)
    row = [sum(1 for _, c in lines if c), len(lines),
           sum(1 for _, c in branches if c), len(branches), skipped]
    totals = [a + b for a, b in zip(totals, row)]
    rows.append((path, row))

def share(hit, total):
    return 100.0 * hit / total if total else 100.0

print("%-40s %-18s %-18s %7s" % ("RTL file", "lines", "branches", "waived"))
for path, (lh, lt, bh, bt, skipped) in rows:
    print("%-40s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%% %7d" %
          (path, lh, lt, share(lh, lt), bh, bt, share(bh, bt), skipped))
lh, lt, bh, bt, skipped = totals
print("%-40s %5d/%-5d %5.1f%% %5d/%-5d %5.1f%% %7d" %
      ("total", lh, lt, share(lh, lt), bh, bt, share(bh, bt), skipped))

for waiver in waivers:
    if waiver[4] == 0:
        problems.append("waiver %s %d-%d matches no coverage point" % tuple(waiver[:3]))
if not files:
    problems.append("no RTL file in %s" % info)
if share(lh, lt) < minimum:
    problems.append("line coverage %.1f%% is below %g%%" % (share(lh, lt), minimum))
if share(bh, bt) < minimum:
    problems.append("branch coverage %.1f%% is below %g%%" % (share(bh, bt), minimum))
for problem in problems:
    print("coverage: " + problem)
print("coverage: %s" % ("FAIL" if problems else "PASS"))
sys.exit(1 if problems else 0)
endef
export COVERAGE_SUMMARY

# ----------------------------------------------------------------------------
# Port digests of the coverage build against the test build
# ----------------------------------------------------------------------------
# Coverage counters must not change what a run does, so every top-level run
# prints the same DIGEST line in both builds. A missing log or line fails,
# so make test must have run the lists in the same build folder first.
define DIGEST_COMPARE
import os, re, sys

tests, reference_dir, coverage_dir = sys.argv[1:4]
runs = []
for text in open(tests):
    fields = text.split()
    if fields and not fields[0].startswith("#"):
        runs.append((fields[0], fields[1] if len(fields) > 1 else "1"))

def digest(directory, test, seed):
    path = os.path.join(directory, "%s_%s.log" % (test, seed))
    if not os.path.exists(path):
        return None, "%s is missing" % path
    lines = [line.strip() for line in open(path, errors="replace") if line.startswith("DIGEST ")]
    if len(lines) != 1:
        return None, "%s holds %d DIGEST lines" % (path, len(lines))
    fields = lines[0].split()
    pattern = " ".join(r"%s \d+ [0-9a-f]{16}" % name for name in ("writes", "reads", "pri", "chk", "apb"))
    if fields[1:3] != [test, seed] or not re.fullmatch(pattern, " ".join(fields[3:])):
        return None, "%s: DIGEST line not understood: %s" % (path, lines[0])
    return lines[0], None

problems = []
for test, seed in runs:
    reference, problem = digest(reference_dir, test, seed)
    if problem:
        problems.append(problem)
        continue
    measured, problem = digest(coverage_dir, test, seed)
    if problem:
        problems.append(problem)
    elif measured != reference:
        problems.append("%s seed %s differs from the test build\n    test:     %s\n    coverage: %s" %
                        (test, seed, reference, measured))
if not runs:
    problems.append("%s lists no test" % tests)
for problem in problems:
    print("digest: " + problem)
print("digest: %d of %d top-level runs match the test build" % (max(len(runs) - len(problems), 0), len(runs)))
print("digest: %s" % ("FAIL" if problems else "PASS"))
sys.exit(1 if problems else 0)
endef
export DIGEST_COMPARE

# ============================================================================
# Sensor voter
# ============================================================================
# The voter's lists run on their own coverage build, with their own merge,
# waivers and cover points. The voter's make variables are read when the
# recipes run, since voter.mk is included after this file.
COV_VOTER_DIR     ?= $(BUILD)/cov_voter
COV_VOTER_GROUPS  ?= 4
COV_VOTER_WAIVERS := dv/voter/coverage_waivers.txt
COV_VOTER_PREFIX  := rtl/bya_voter
COV_VOTER_TESTS   := $(COV_VOTER_DIR)/tests.list
COV_VOTER_POINT_ARGS  = $(foreach groups,$(COV_VOTER_GROUPS),$(COV_VOTER_DIR)/runs/g$(groups).txt \
                          $(COV_VOTER_DIR)/logs/g$(groups))
COV_VOTER_DIGEST_ARGS = $(foreach groups,$(COV_VOTER_GROUPS),$(BUILD)/logs/voter_g$(groups)_vl \
                          $(COV_VOTER_DIR)/logs/g$(groups))

COV_VOTER_BUILDS  := $(COV_VOTER_GROUPS:%=coverage-voter-build-g%)
COV_VOTER_RUNS    := $(COV_VOTER_GROUPS:%=coverage-voter-run-g%)

.PHONY: coverage-voter coverage-voter-build coverage-voter-list coverage-voter-points \
        coverage-voter-digests $(COV_VOTER_BUILDS) $(COV_VOTER_RUNS)

coverage-voter-build: $(COV_VOTER_BUILDS)

$(COV_VOTER_BUILDS): coverage-voter-build-g%:
	@mkdir -p $(COV_VOTER_DIR)/vl
	@echo "$(VERILATOR) coverage build voter GROUPS=$*"
	@$(VERILATOR) $(COV_BUILD_FLAGS) --Mdir $(COV_VOTER_DIR)/vl/g$* -o Vbya_voter_tb \
	  --top-module bya_voter_tb +define+BYA_VOTER_GROUPS=$* \
	  -f $(VOTER_RTL_F) -f $(VOTER_CHK_F) -f $(VOTER_TB_F) \
	  > $(COV_VOTER_DIR)/vl/g$*.log 2>&1 || { tail -40 $(COV_VOTER_DIR)/vl/g$*.log; exit 1; }

# The fixed lists are run, without the extra seeds of make test SEEDS=N.
# A failing run that is not a known failure fails the target as well, so
# that a coverage build which behaves unlike the test build is seen.
coverage-voter-list:
	@mkdir -p $(COV_VOTER_DIR)
	@cat $(VOTER_LISTS) > $(COV_VOTER_TESTS)

$(COV_VOTER_RUNS): coverage-voter-run-g%: coverage-voter-build-g% coverage-voter-list
	@rm -rf $(COV_VOTER_DIR)/dat/g$* $(COV_VOTER_DIR)/logs/g$* $(COV_VOTER_DIR)/runs/g$*.txt
	@mkdir -p $(COV_VOTER_DIR)/dat/g$* $(COV_VOTER_DIR)/runs
	@rc=0; \
	dv/scripts/run_tests.sh cov-voter-g$* $(COV_VOTER_TESTS) $(VOTER_KNOWN) $(COV_VOTER_DIR)/logs/g$* $(JOBS) \
	  "$(COV_VOTER_DIR)/vl/g$*/Vbya_voter_tb +TEST={test} +SEED={seed} $(VL_RUN_FLAGS) +verilator+coverage+file+$(COV_VOTER_DIR)/dat/g$*/{test}_{seed}.dat" \
	  > $(COV_VOTER_DIR)/runs/g$*.txt || rc=1; \
	echo "coverage: $$(tail -1 $(COV_VOTER_DIR)/runs/g$*.txt)"; \
	grep -E '^cov-voter-g[0-9]+ (FAIL|XPASS) ' $(COV_VOTER_DIR)/runs/g$*.txt | sed 's/^/coverage: /'; \
	[ $$rc = 0 ] || { echo "coverage: a voter run failed or a list is missing"; exit 1; }

# The digests are compared with the logs of make test-voter-vl
ifneq ($(filter test test-voter test-voter-vl,$(MAKECMDGOALS)),)
coverage-voter: | test-voter-vl
endif

coverage-voter: $(COV_VOTER_RUNS)
	@files=""; \
	for groups in $(COV_VOTER_GROUPS); do \
	  while read -r _ verdict test _ seed _; do \
	    [ "$$verdict" = PASS ] && files="$$files $(COV_VOTER_DIR)/dat/g$$groups/$${test}_$${seed}.dat"; \
	  done < <(grep -E '^cov-voter-g[0-9]+ PASS ' $(COV_VOTER_DIR)/runs/g$$groups.txt); \
	done; \
	[ -n "$$files" ] || { echo "coverage: no passing voter run to merge"; exit 1; }; \
	for f in $$files; do test -s $$f || { echo "coverage: missing $$f"; exit 1; }; done; \
	echo "coverage: merging $$(echo $$files | wc -w) voter runs"; \
	$(VERILATOR_COV) --write $(COV_VOTER_DIR)/merged.dat $$files > $(COV_VOTER_DIR)/merge.log 2>&1 \
	  || { cat $(COV_VOTER_DIR)/merge.log; exit 1; }; \
	$(VERILATOR_COV) --write-info $(COV_VOTER_DIR)/merged.info $(COV_VOTER_DIR)/merged.dat \
	  >> $(COV_VOTER_DIR)/merge.log 2>&1 || { cat $(COV_VOTER_DIR)/merge.log; exit 1; }; \
	rm -rf $(COV_VOTER_DIR)/annotated; \
	$(VERILATOR_COV) --annotate $(COV_VOTER_DIR)/annotated --annotate-min 1 $(COV_VOTER_DIR)/merged.dat \
	  >> $(COV_VOTER_DIR)/merge.log 2>&1 || { cat $(COV_VOTER_DIR)/merge.log; exit 1; }
	@rc=0; \
	python3 -c "$$COVERAGE_SUMMARY" $(COV_VOTER_DIR)/merged.info $(COV_VOTER_WAIVERS) \
	  $(COV_VOTER_PREFIX) $(COV_SKIP_PREFIX) $(COV_MIN) | tee $(COV_VOTER_DIR)/summary.txt; \
	[ $${PIPESTATUS[0]} = 0 ] || rc=1; \
	python3 -c "$$COVER_POINT_SUMMARY" $(COV_VOTER_WAIVERS) $(COV_VOTER_POINT_ARGS) \
	  | tee $(COV_VOTER_DIR)/cover_points.txt; [ $${PIPESTATUS[0]} = 0 ] || rc=1; \
	python3 -c "$$VOTER_DIGEST_COMPARE" $(COV_VOTER_TESTS) $(COV_VOTER_DIGEST_ARGS) \
	  | tee $(COV_VOTER_DIR)/digests.txt; [ $${PIPESTATUS[0]} = 0 ] || rc=1; \
	exit $$rc

# Cover points of the last voter run
coverage-voter-points:
	@python3 -c "$$COVER_POINT_SUMMARY" $(COV_VOTER_WAIVERS) $(COV_VOTER_POINT_ARGS)

# Port digests of the last voter run against the logs of make test-voter
coverage-voter-digests:
	@python3 -c "$$VOTER_DIGEST_COMPARE" $(COV_VOTER_TESTS) $(COV_VOTER_DIGEST_ARGS)

# ----------------------------------------------------------------------------
# Sum of the cover point counts of the passing runs
# ----------------------------------------------------------------------------
# Every passing run prints each point as "COVER name count" at its end. A
# passing run without the lines, or a point with no hit, fails. Arguments:
# the waiver file, then a run summary and its log folder for each build.
define COVER_POINT_SUMMARY
import os, re, sys

waiver_file = sys.argv[1]
builds = list(zip(sys.argv[2::2], sys.argv[3::2]))
totals = {}
problems = []

# Points that no legal stimulus can reach, each with its reason
waived = {}
for number, text in enumerate(open(waiver_file), 1):
    fields = text.strip().split(None, 2)
    if fields and fields[0] == "cover":
        if len(fields) < 3:
            problems.append("%s:%d: a cover waiver needs the point and a reason" % (waiver_file, number))
        else:
            waived[fields[1]] = fields[2]

passed = 0
for runs, logdir in builds:
    for text in open(runs):
        match = re.match(r"^cov-[A-Za-z0-9_-]+ PASS (\S+) seed (\S+)$$", text.strip())
        if not match:
            continue
        passed += 1
        log = os.path.join(logdir, "%s_%s.log" % match.groups())
        seen = 0
        for line in open(log, errors="replace"):
            point = re.match(r"^COVER (\S+) (\d+)$$", line.strip())
            if point:
                seen += 1
                totals[point.group(1)] = totals.get(point.group(1), 0) + int(point.group(2))
        if seen == 0:
            problems.append("%s has no cover point lines" % log)
if not builds:
    problems.append("no coverage build given")
if passed == 0:
    problems.append("no passing run")

width = max([len(name) for name in totals] + [10])
print("%-*s %10s" % (width, "cover point", "hits"))
for name in sorted(totals):
    print("%-*s %10d" % (width, name, totals[name]))
for name in sorted(name for name in totals if totals[name] == 0 and name not in waived):
    problems.append("cover point %s is not hit" % name)
for name in sorted(waived):
    if name not in totals:
        problems.append("waived cover point %s is not in the runs" % name)
    elif totals[name]:
        problems.append("waived cover point %s is hit %d times; remove its waiver" % (name, totals[name]))
    else:
        print("cover points: %s waived: %s" % (name, waived[name]))
hit = sum(1 for name in totals if totals[name])
print("cover points: %d of %d hit, %d waived, over %d passing runs" % (hit, len(totals), len(waived), passed))
for problem in problems:
    print("coverage: " + problem)
print("cover points: %s" % ("FAIL" if problems else "PASS"))
sys.exit(1 if problems else 0)
endef
export COVER_POINT_SUMMARY

# ----------------------------------------------------------------------------
# Port digests of the voter's coverage build against its test build
# ----------------------------------------------------------------------------
# The voter's testbench ends every run with "DIGEST" and a 64-bit hash of the
# frames seen at the ports. Arguments: the test list, then the test build's
# and the coverage build's log folders for each GROUPS value.
define VOTER_DIGEST_COMPARE
import os, re, sys

tests = sys.argv[1]
folders = list(zip(sys.argv[2::2], sys.argv[3::2]))
runs = []
for text in open(tests):
    fields = text.split()
    if fields and not fields[0].startswith("#"):
        runs.append((fields[0], fields[1] if len(fields) > 1 else "1"))

def digest(directory, test, seed):
    path = os.path.join(directory, "%s_%s.log" % (test, seed))
    if not os.path.exists(path):
        return None, "%s is missing" % path
    lines = [line.strip() for line in open(path, errors="replace") if line.startswith("DIGEST")]
    if len(lines) != 1:
        return None, "%s holds %d DIGEST lines" % (path, len(lines))
    if not re.fullmatch(r"DIGEST [0-9a-f]{16}", lines[0]):
        return None, "%s: DIGEST line not understood: %s" % (path, lines[0])
    return lines[0], None

problems = []
compared = 0
for reference_dir, coverage_dir in folders:
    for test, seed in runs:
        compared += 1
        reference, problem = digest(reference_dir, test, seed)
        if problem:
            problems.append(problem)
            continue
        measured, problem = digest(coverage_dir, test, seed)
        if problem:
            problems.append(problem)
        elif measured != reference:
            problems.append("%s seed %s differs from the test build in %s\n    test:     %s\n    coverage: %s" %
                            (test, seed, coverage_dir, reference, measured))
if not runs:
    problems.append("%s lists no test" % tests)
if not folders:
    problems.append("no voter log folder given")
for problem in problems:
    print("digest: " + problem)
print("digest: %d of %d voter runs match the test build" % (max(compared - len(problems), 0), compared))
print("digest: %s" % ("FAIL" if problems else "PASS"))
sys.exit(1 if problems else 0)
endef
export VOTER_DIGEST_COMPARE

.DEFAULT_GOAL := $(COV_SAVED_GOAL)
