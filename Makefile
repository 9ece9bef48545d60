# Jigsaw-ROC build and checks
#
# make ci runs lint, test, elab, formal, coverage and mutants. Team tool
# commands live in tools/tools.mk, the test list in dv/tests.mk.

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := help
.SUFFIXES:

BUILD_DIR ?= build

# Jobs at a time: as many as the cores this make may use, unless JOBS is given.
# A build compiles in up to BUILD_JOBS jobs, never more than JOBS.
ifndef JOBS
JOBS := $(shell nproc 2>/dev/null || echo 2)
endif
BUILD_JOBS ?= $(if $(filter 1,$(JOBS)),1,2)

# A step's own make runs JOBS jobs at a time, except under make ci, where every
# make below it shares the job slots of make ci
SUBMAKE_JOBS = $(if $(CI_SHARED_JOBS),,-j $(JOBS))

include tools/tools.mk
include tools/synth.mk
include tools/netlist.mk
include dv/tests.mk
include dv/formal/formal.mk

RTL_LIST ?= rtl/jr_rtl.f
SVA_LIST ?= rtl/jr_sva.f
TOP ?= jr_top

# Shipped builds differ only in the matrix size of the top
BUILDS := full stat pnr
full.params := -GNUM_CORE_COLS=50 -GNUM_REGION_ROWS=96
stat.params := -GNUM_CORE_COLS=2 -GNUM_REGION_ROWS=96
pnr.params := -GNUM_CORE_COLS=2 -GNUM_REGION_ROWS=8

VERILATOR ?= verilator
SLANG ?= slang
PYTHON ?= python3

.PHONY: help ci lint lint-files elab elab-slice elab-stat elab-full test run-test mutants mutants-draw \
  coverage model clean print-team-tools

help:
	@echo "make ci        lint, test, elab, formal, coverage and mutants side by side, as CI runs them"
	@echo "make lint      open linters on every shipped build (LINT_TOP=module lints another top)"
	@echo "make test      every test of dv/tests.mk (SIM=$(TEAM_SIM) or SIM=verilator, SEEDS=...)"
	@echo "               SEED=n runs every test with that seed alone, TESTS=name one test"
	@echo "               BUILD_ONLY=1 builds every test without running it"
	@echo "make elab      synthesis lint of the layout and statistical slices (elab-full: the full chip)"
	@echo "make formal    the SymbiYosys proofs of dv/formal"
	@echo "make coverage  line, branch and cover-point coverage of every test under Verilator (coverage-report reprints it)"
	@echo "make mutants   the mutant table rows of units enabled in dv/mutants/units.txt"
	@echo "make netlist-test  reset from X, a top-level scenario and forced upsets on synthesized netlists"

# ------------------------------------------------------------------------------
# Lint

LINT_TOP ?= $(TOP)
ifeq ($(LINT_TOP),jr_top)
LINT_BUILDS ?= $(BUILDS)
else
LINT_BUILDS ?= custom
custom.params := $(LINT_PARAMS)
endif
LINT_SMALL := $(lastword $(LINT_BUILDS))

VERILATOR_LINT := $(VERILATOR) --lint-only -Wall --timescale 1ns/1ps lint/verilator.vlt
SLANG_LINT := $(SLANG) -q -f lint/slang.f

# slang reads every build in seconds. Verilator's -Wall lint expands every
# region instance: the 2 x 96 slice took 45 minutes and 8 GB, and the full chip
# ran out of memory at 23 GB. The regions, the column and every periphery unit
# are the same modules in all builds, so Verilator lints the smallest build
# only, and lint-verilator-<build> still lints a larger one on request.
VERILATOR_LINT_BUILDS ?= $(LINT_SMALL)

LINT_TARGETS := $(foreach b,$(LINT_BUILDS),lint-slang-$(b)) \
  $(foreach b,$(VERILATOR_LINT_BUILDS),lint-verilator-$(b)) \
  lint-verilator-sva lint-slang-sva

lint:
	@$(MAKE) --no-print-directory -k $(SUBMAKE_JOBS) --output-sync=target $(LINT_TARGETS)
	@echo "lint: $(LINT_TOP) clean under slang in builds $(LINT_BUILDS), under Verilator in $(VERILATOR_LINT_BUILDS), and with checkers"

# Refuse to lint a design that is not all there
lint-files:
	@if [ "$(LINT_TOP)" = jr_top ] && [ ! -f rtl/jr_top.sv ]; then \
	  echo "lint: rtl/jr_top.sv is missing, so the chip cannot be linted" \
	    "(LINT_TOP=module RTL_LIST=list lints another top)"; exit 1; fi
	@for list in $(RTL_LIST) $(SVA_LIST); do \
	  for file in $$(grep -v '^\s*\(#\|//\|-\|$$\)' $$list); do \
	    [ -f "$$file" ] || { echo "lint: $$list names $$file, which is missing"; exit 1; }; \
	  done; done

lint-verilator-%: lint-files
	$(VERILATOR_LINT) -f $(RTL_LIST) --top-module $(LINT_TOP) $($*.params)

lint-slang-%: lint-files
	$(SLANG_LINT) -f $(RTL_LIST) --top $(LINT_TOP) $($*.params)

# Checkers are linted once, at the smallest build
lint-verilator-sva: lint-files
	$(VERILATOR_LINT) -f $(RTL_LIST) -f $(SVA_LIST) --top-module $(LINT_TOP) \
	  $($(LINT_SMALL).params)

lint-slang-sva: lint-files
	$(SLANG_LINT) -f $(RTL_LIST) -f $(SVA_LIST) --top $(LINT_TOP) $($(LINT_SMALL).params)

# ------------------------------------------------------------------------------
# Elaboration by the synthesis tool

ELAB_TOP ?= $(TOP)
ELAB_DIR := $(BUILD_DIR)/elab
ELAB_FULL_TIMEOUT ?= 600

# The layout slice (2 x 8) holds every module and every connection between
# matrix and periphery, and the statistical slice (2 x 96) every segment of a
# full-height column. Both are read flat in seconds. The full chip of some 30
# million flops differs from them only in the number of columns; its flat read
# took over ten minutes on a loaded machine, so it runs as elab-full, outside
# the per-landing checks. Each log must give exactly the warnings of the expected
# list in tools/, and the slice is read once more with the clock gate model to
# show that the listed same-edge races come only from the black box.
ELAB_PARAMS ?= $(pnr.params)
ELAB_STAT_PARAMS ?= $(stat.params)
ELAB_FULL_PARAMS ?= $(full.params)

elab:
	@$(MAKE) --no-print-directory $(SUBMAKE_JOBS) --output-sync=target elab-slice elab-stat

elab-stat:
	@mkdir -p $(ELAB_DIR)
	@start=$$(date +%s); \
	echo "$(call ELAB_CMD,$(ELAB_TOP),$(RTL_LIST),$(ELAB_STAT_PARAMS))"; \
	$(call ELAB_CMD,$(ELAB_TOP),$(RTL_LIST),$(ELAB_STAT_PARAMS)) 2>&1 | tee $(ELAB_DIR)/stat.log; \
	$(call ELAB_CHECK,$(ELAB_DIR)/stat.log); \
	echo "[elab] statistical slice clean in $$(( $$(date +%s) - start )) s"

elab-slice:
	@mkdir -p $(ELAB_DIR)
	@start=$$(date +%s); \
	echo "$(call ELAB_CMD,$(ELAB_TOP),$(RTL_LIST),$(ELAB_PARAMS))"; \
	$(call ELAB_CMD,$(ELAB_TOP),$(RTL_LIST),$(ELAB_PARAMS)) 2>&1 | tee $(ELAB_DIR)/slice.log; \
	echo "[elab] slice read again with the clock gate model"; \
	$(call ELAB_GATE_CMD,$(ELAB_TOP),$(RTL_LIST),$(ELAB_PARAMS)) > $(ELAB_DIR)/slice_gate.log 2>&1; \
	$(call ELAB_CHECK,$(ELAB_DIR)/slice.log,$(ELAB_DIR)/slice_gate.log); \
	echo "[elab] slice clean in $$(( $$(date +%s) - start )) s"

elab-full:
	@mkdir -p $(ELAB_DIR)
	@start=$$(date +%s); \
	echo "$(call ELAB_CMD,$(ELAB_TOP),$(RTL_LIST),$(ELAB_FULL_PARAMS))"; \
	timeout --kill-after=10 $(ELAB_FULL_TIMEOUT) \
	  $(call ELAB_CMD,$(ELAB_TOP),$(RTL_LIST),$(ELAB_FULL_PARAMS)) 2>&1 | tee $(ELAB_DIR)/full.log \
	  || { code=$$?; [ $$code -ne 124 ] || echo "[elab] full size ran past $(ELAB_FULL_TIMEOUT) s"; \
	       exit $$code; }; \
	$(call ELAB_CHECK,$(ELAB_DIR)/full.log); \
	echo "[elab] full size clean in $$(( $$(date +%s) - start )) s"

# ------------------------------------------------------------------------------
# Tests

SIM ?= $(TEAM_SIM)
SEEDS ?= 1
TEST_TIMEOUT ?= 600
TEST_DIR := $(BUILD_DIR)/test/$(SIM)
KNOWN_ISSUES := dv/known_issues.txt

test_list = dv/$(1).f
test_top = $(or $($(1).top),$(notdir $(1)))
test_seeds = $(or $(SEED),$($(1).seeds),$(SEEDS))
test_timeout = $(or $($(1).timeout),$(TEST_TIMEOUT))
# A list is a C++ harness when it, or a list it names with -f, holds a .cpp file
test_sources = $(shell list=$(call test_list,$(1)); cat $$list $$(sed -n 's/^-f *//p' $$list) 2>/dev/null)
test_kind = $(if $(filter %.cpp,$(call test_sources,$(1))),cpp,sv)
test_build = $(call $(SIM)_build_$(call test_kind,$(1)),$(call test_list,$(1)),$(call test_top,$(1)),$(TEST_DIR)/$(1))
test_run = $(call $(SIM)_run_$(call test_kind,$(1)),$(call test_list,$(1)),$(call test_top,$(1)),$(TEST_DIR)/$(1),$(2))

VERILATOR_SIM = $(VERILATOR) --assert --timescale 1ns/1ps -Wno-fatal -j $(BUILD_JOBS)
verilator_build_sv = $(VERILATOR_SIM) --binary --timing -f $(1) --top-module $(2) \
  -Mdir $(3)/obj -o sim
verilator_build_cpp = $(VERILATOR_SIM) --cc --exe --build -f $(1) --top-module $(2) \
  -Mdir $(3)/obj -o sim
verilator_run_sv = $(3)/obj/sim +verilator+seed+$(4) +verilator+rand+reset+2 +seed=$(4)
verilator_run_cpp = $(verilator_run_sv)

# Top-level tests first, as they take longest
TEST_RESULTS := $(foreach t,$(filter top/%,$(TESTS)) $(filter-out top/%,$(TESTS)),$(TEST_DIR)/$(t).result)

# Build once, run every seed, and leave pass, fail, no-build or timeout. A test with
# .scenarios runs each scenario that its harness lists as a run of its own, so
# that the runs spread over the job slots.
$(TEST_DIR)/%.result: FORCE
	@name=$*; dir=$(TEST_DIR)/$*; start=$$(date +%s); \
	rm -rf $$dir; mkdir -p $$dir; result=pass; \
	if [ ! -f $(call test_list,$*) ]; then \
	  echo "missing $(call test_list,$*)" > $$dir/build.log; result=no-build; \
	elif ! echo "[test] $$name: $(call test_build,$*)" \
	    || ! $(call test_build,$*) > $$dir/build.log 2>&1; then \
	  result=no-build; \
	elif [ -n "$(BUILD_ONLY)" ]; then \
	  result=built; \
	elif [ -n "$($*.scenarios)" ]; then \
	  $(call scenario_runs,$*); \
	else \
	  for seed in $(call test_seeds,$*); do \
	    code=0; \
	    echo "[test] $$name: $(call test_run,$*,$$seed)"; \
	    timeout --kill-after=10 $(call test_timeout,$*) $(call test_run,$*,$$seed) \
	      > $$dir/run-$$seed.log 2>&1 || code=$$?; \
	    if [ $$code -eq 124 ] || [ $$code -eq 137 ]; then result=timeout; break; \
	    elif [ $$code -ne 0 ]; then result=fail; fi; \
	  done; \
	fi; \
	echo $$result > $@; \
	printf '[test] %-44s %-8s %4ss  %s\n' "$$name" "$$result" "$$(( $$(date +%s) - start ))" "$$dir"

# List the scenarios with the first seed, then run every seed of every scenario in
# a make of its own, which takes its jobs from the job slots of this one. A
# scenario keeps the seed of its place in the whole list, as with one run.
define scenario_runs
echo "[test] $$name: $(call test_run,$(1),$(firstword $(call test_seeds,$(1)))) +list=1"; \
timeout --kill-after=10 $(call test_timeout,$(1)) $(call test_run,$(1),$(firstword $(call test_seeds,$(1)))) \
  +list=1 > $$dir/scenarios.log 2>&1 || result=fail; \
scenarios=$$(sed -n 's/^scenario //p' $$dir/scenarios.log); \
[ -n "$$scenarios" ] || { result=fail; echo "[test] $$name: the harness listed no scenario"; }; \
runs=""; \
for seed in $(call test_seeds,$(1)); do \
  for scenario in $$scenarios; do runs="$$runs $$dir/run-$$seed-$$scenario.code"; done; \
done; \
echo "[test] $$name: $$(echo $$scenarios | wc -w) scenarios, each a run of its own"; \
[ -z "$$runs" ] || $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $$runs || true; \
for run in $$runs; do \
  code=$$(cat $$run 2>/dev/null || echo missing); \
  if [ "$$code" = 124 ] || [ "$$code" = 137 ]; then result=timeout; \
  elif [ "$$code" != 0 ] && [ $$result = pass ]; then result=fail; fi; \
done
endef

# One scenario and seed of a test, as dir/run-SEED-SCENARIO.code, holding the exit code
$(TEST_DIR)/%.code: FORCE
	@test=$(patsubst %/,%,$(dir $*)); run=$(notdir $*); seed=$$(echo $$run | cut -d- -f2); \
	scenario=$$(echo $$run | cut -d- -f3-); start=$$(date +%s); code=0; \
	timeout --kill-after=10 $(call test_timeout,$(patsubst %/,%,$(dir $*))) \
	  $(call test_run,$(patsubst %/,%,$(dir $*)),$$seed) +test=$$scenario \
	  > $(TEST_DIR)/$*.log 2>&1 || code=$$?; \
	echo $$code > $@; \
	verdict=$$(sed -n "s/^=== $$scenario: \([A-Z]*\),.*/\1/p" $(TEST_DIR)/$*.log | tail -1); \
	printf '[test] %-44s %-8s %4ss  seed %s, exit %s\n' "$$test:$$scenario" "$${verdict:-none}" \
	  "$$(( $$(date +%s) - start ))" "$$seed" "$$code"

FORCE:

# A known issue names a test, or one scenario of a scenario harness as TEST:SCENARIO.
# A harness run prints "=== NAME: PASS" or "=== NAME: FAIL" per scenario and ends
# with "SUITE: N passed, N failed". Such a test fails as a known issue only when
# every run ended and each failing scenario is listed.
known_reason = awk -v n="$(1)" '$$1 == n { $$1 = ""; sub(/^ +/, ""); print; exit }' $(KNOWN_ISSUES) 2>/dev/null || true
scenario_verdicts = cat $(TEST_DIR)/$(1)/run-*.log 2>/dev/null | \
  awk '/^=== [^ ]+: (PASS|FAIL),/ { name = $$2; verdict = $$3; sub(/:$$/, "", name); sub(/,$$/, "", verdict); print name, verdict }'

define summarize_tests
passed=0; failed=0; known=0; \
for name in $(TESTS); do \
  result=$$(cat $(TEST_DIR)/$$name.result 2>/dev/null || echo missing); \
  reason=$$($(call known_reason,$$name)); \
  verdicts=$$($(call scenario_verdicts,$$name)); \
  for entry in $$(awk -v p="$$name:" 'index($$1, p) == 1 { print substr($$1, length(p) + 1) }' $(KNOWN_ISSUES) 2>/dev/null); do \
    if echo "$$verdicts" | grep -qx "$$entry PASS" && ! echo "$$verdicts" | grep -qx "$$entry FAIL"; then \
      echo "[test] $$name:$$entry passes but is listed in $(KNOWN_ISSUES)"; fi; \
  done; \
  if [ "$$result" = pass ] || [ "$$result" = built ]; then \
    passed=$$((passed + 1)); \
    [ -z "$$reason" ] || echo "[test] $$name passes but is listed in $(KNOWN_ISSUES)"; \
  elif [ -n "$$reason" ]; then \
    known=$$((known + 1)); echo "[test] known issue: $$name ($$result): $$reason"; \
  else \
    ended=yes; listed=""; unlisted=""; \
    for log in $(TEST_DIR)/$$name/run-*.log; do \
      grep -qE '^[a-z_]+: [0-9]+ passed, [0-9]+ failed$$' $$log 2>/dev/null || ended=no; done; \
    for scenario in $$(echo "$$verdicts" | awk '$$2 == "FAIL" { print $$1 }' | sort -u); do \
      why=$$($(call known_reason,$$name:$$scenario)); \
      if [ -n "$$why" ]; then listed="$$listed $$scenario"; \
        echo "[test] known issue: $$name:$$scenario: $$why"; \
      else unlisted="$$unlisted $$scenario"; fi; \
    done; \
    if [ "$$result" = fail ] && [ $$ended = yes ] && [ -n "$$listed" ] && [ -z "$$unlisted" ]; then \
      known=$$((known + 1)); \
    else \
      failed=$$((failed + 1)); \
      [ -z "$$unlisted" ] || echo "[test] FAILED: $$name scenarios not listed as known issues:$$unlisted"; \
      [ $$ended = yes ] || [ "$$result" != fail ] || echo "[test] FAILED: $$name: a run did not reach its summary line"; \
      echo "[test] FAILED: $$name ($$result), logs in $(TEST_DIR)/$$name"; \
    fi; \
  fi; \
done; \
echo "[test] known issues that failed as listed in $(KNOWN_ISSUES): $$known"; \
echo "$$passed passed, $$failed failed" | tee $(TEST_DIR)/summary.txt; \
[ $$failed -eq 0 ]
endef

test:
	@echo "[test] $(words $(TESTS)) tests with $(SIM), default seeds $(SEEDS), $(JOBS) at a time"
	@mkdir -p $(TEST_DIR); rm -f $(TEST_RESULTS)
	@$(MAKE) --no-print-directory $(SUBMAKE_JOBS) $(TEST_RESULTS)
	@$(summarize_tests)

# One test by name, as the mutant runner calls it: make run-test TEST=unit/x/tb_x
run-test:
	@[ -n "$(TEST)" ] || { echo "run-test: set TEST"; exit 1; }
	@$(MAKE) --no-print-directory $(TEST_DIR)/$(TEST).result

# Coverage reruns the tests above, so it comes after them
include dv/coverage/coverage.mk

# ------------------------------------------------------------------------------
# Mutants

MUTANT_TABLE ?= dv/mutants/mutants.csv
MUTANT_UNITS ?= dv/mutants/units.txt

mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) --units $(MUTANT_UNITS) \
	  --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS) --sim $(SIM)

# Equivalence proofs of the surviving rows marked equivalent
.PHONY: mutants-equiv
mutants-equiv:
	@for script in dv/mutants/equiv/row*.sh; do echo "[mutants] $$script"; bash $$script; done

# Draw rows for units of the units file that the table lacks; commit the table before any run
mutants-draw:
	$(PYTHON) dv/mutants/draw.py --units $(MUTANT_UNITS) --table $(MUTANT_TABLE)

# ------------------------------------------------------------------------------
# Register package, C header and register table, from sw/regs.csv

.PHONY: regs
regs:
	$(PYTHON) sw/gen_regs.py

# ------------------------------------------------------------------------------
# Not built yet

model:
	@echo "make $@: not built yet"; exit 1

# ------------------------------------------------------------------------------
# CI: every step runs, and any failure fails the whole
#
# The steps run side by side and share the JOBS job slots of make ci, which the
# makes below them and the mutant runner draw from, so that no step waits for
# another and the cores stay busy. Coverage starts first, as its top-level builds
# followed by its suites are the longest chains, and within a step the top-level
# tests go first. Each step writes its log to $(CI_DIR) and prints it whole when it
# ends.

CI_DIR := $(BUILD_DIR)/ci
CI_STEPS ?= coverage test formal mutants lint elab

ci:
	@rm -rf $(CI_DIR); mkdir -p $(CI_DIR)
	@echo "=== make ci: $(CI_STEPS) side by side, $(JOBS) jobs at a time, logs in $(CI_DIR)"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(JOBS) CI_SHARED_JOBS=1 \
	  $(addprefix ci-,$(CI_STEPS)) || true; \
	failed=""; \
	for step in $(CI_STEPS); do \
	  read code seconds 2>/dev/null < $(CI_DIR)/$$step.status || { code=missing; seconds=-; }; \
	  [ "$$code" = 0 ] && verdict=passed || { verdict=FAILED; failed="$$failed $$step"; }; \
	  printf '=== %-8s %-6s in %5s s\n' $$step $$verdict $$seconds; \
	done; \
	echo "=== all steps ended after $$(( $$(date +%s) - start )) s"; \
	if [ -n "$$failed" ]; then echo "=== ci failed:$$failed"; else echo "=== ci passed"; fi; \
	echo "=== tests"; cat $(TEST_DIR)/summary.txt 2>/dev/null || echo "no test summary"; \
	[ -z "$$failed" ]

# One step, its exit code and time in its status file. The lock keeps the logs of
# two steps that end together apart.
ci-%:
	@start=$$(date +%s); code=0; \
	$(MAKE) --no-print-directory --keep-going --output-sync=target $* > $(CI_DIR)/$*.log 2>&1 \
	  || code=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "$$code $$seconds" > $(CI_DIR)/$*.status; \
	{ echo "=== make $*"; cat $(CI_DIR)/$*.log; \
	  echo "=== make $* ended with exit code $$code after $$seconds s"; } > $(CI_DIR)/$*.out; \
	flock $(CI_DIR)/print.lock cat $(CI_DIR)/$*.out

clean:
	rm -rf $(BUILD_DIR)

print-team-tools:
	@echo $(TEAM_TOOLS)
