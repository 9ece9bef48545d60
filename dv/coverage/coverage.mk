# Coverage

COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_WAIVERS ?= dv/coverage/waivers.txt
COVERAGE_GOAL ?= 90
COVERAGE_OPTIONS := --coverage-line --coverage-user
VERILATOR_COVERAGE ?= verilator_coverage

# Tests that the waiver file skips, with the top-level tests first, as they take longest to build
COVERAGE_SKIPPED := $(shell awk '$$1 == "skip" { print $$2 }' $(COVERAGE_WAIVERS) 2>/dev/null)
COVERAGE_TESTS ?= $(filter top/%,$(filter-out $(COVERAGE_SKIPPED),$(TESTS))) \
  $(filter-out top/% $(COVERAGE_SKIPPED),$(TESTS))
COVERAGE_RESULTS = $(foreach t,$(COVERAGE_TESTS),$(COVERAGE_DIR)/$(t).result)

# A test with .scenarios (dv/tests.mk) runs each scenario that its harness lists as
# a run of its own, with the seed of its place in the whole list, as make test does
# The top-level builds, and then their scenarios, are the longest chains of the run,
# so they are built first and split into as many compile jobs as the whole run has
top/jr_top_ci.coverage_build_jobs = $(JOBS)
top/jr_top_upset.coverage_build_jobs = $(JOBS)

# Split the 16-row column test into its directed cases, its configuration chain
# cases and its random case. With its streaming cases it took 420 s of CPU a seed
# under coverage, and a loaded machine gives a run half a core. The directed part
# with the chain cases in it then ran past the test limit of 600 s, also with only
# two other simulations on eight cores, so the chain cases run as a part of their own.
unit/core_col/tb_core_col.coverage_parts := +group=directed +group=chains +group=random

# Compile the generated code at -O1 instead of Verilator's -Os. A unit build with
# real regions generates over 200 MB of C++, and -O1 compiles it in about 60% of
# the CPU time of -Os, while the runs keep to their limits.
COVERAGE_OPT_FAST ?= -O1

# Verilate into as many files as there are compile jobs, then compile with a make
# of its own, which takes its compile jobs from the job slots of make coverage, or
# of make ci, so that a build uses idle cores without crowding the runs.
coverage_verilate = $(VERILATOR_SIM) --output-groups $(BUILD_JOBS) -f $(1) --top-module $(2) \
  -Mdir $(3)/obj -o sim $(COVERAGE_OPTIONS)
coverage_compile = $(MAKE) --no-print-directory -C $(3)/obj -f V$(2).mk OPT_FAST=$(COVERAGE_OPT_FAST)

# A C++ harness never writes the counts itself, so a bound writer does it from each model's final step
coverage_writer = dv/coverage/jr_coverage_writer.sv $(3)/coverage_bind.sv dv/coverage/jr_coverage_writer.cpp
coverage_build_sv = $(call coverage_verilate,$(1),$(2),$(3)) --main --exe --timing && $(call coverage_compile,$(1),$(2),$(3))
coverage_build_cpp = echo "bind $(2) jr_coverage_writer u_coverage_writer ();" > $(3)/coverage_bind.sv && \
  $(call coverage_verilate,$(1),$(2),$(3)) --cc --exe $(coverage_writer) && $(call coverage_compile,$(1),$(2),$(3))
coverage_run_sv = $(call verilator_run_sv,$(1),$(2),$(3),$(4)) +verilator+coverage+file+$(3)/seed-$(4)-$(5).dat
coverage_run_cpp = env COVERAGE_PREFIX=$(3)/seed-$(4)-$(5) $(call verilator_run_cpp,$(1),$(2),$(3),$(4))

coverage_kind = $(call test_kind,$(1))
coverage_build = $(call coverage_build_$(call coverage_kind,$(1)),$(call test_list,$(1)),$(call test_top,$(1)),$(COVERAGE_DIR)/$(1))
coverage_run = $(call coverage_run_$(call coverage_kind,$(1)),$(call test_list,$(1)),$(call test_top,$(1)),$(COVERAGE_DIR)/$(1),$(2),$(3))

# Each run of a test is a target of its own: seed, and part where the test has parts.
# The runs of a test with scenarios are known only once it is built.
coverage_parts = $(or $($(1).coverage_parts),all)
coverage_runs = $(if $($(1).scenarios),,$(foreach seed,$(call test_seeds,$(1)),$(foreach part,$(call coverage_parts,$(1)),run-$(seed)-$(lastword $(subst =, ,$(part))))))
coverage_option = $(if $($(2).scenarios),+test=$(1),$(filter %=$(1),$(call coverage_parts,$(2))))

$(foreach t,$(COVERAGE_TESTS),$(eval $(COVERAGE_DIR)/$(t).result: $(COVERAGE_DIR)/$(t)/build.code \
  $(foreach r,$(call coverage_runs,$(t)),$(COVERAGE_DIR)/$(t)/$(r).code)))
$(foreach t,$(COVERAGE_TESTS),$(foreach r,$(call coverage_runs,$(t)),$(eval \
  $(COVERAGE_DIR)/$(t)/$(r).code: $(COVERAGE_DIR)/$(t)/build.code)))
$(foreach t,$(COVERAGE_TESTS),$(if $($(t).coverage_build_jobs),$(eval \
  $(COVERAGE_DIR)/$(t)/build.code: BUILD_JOBS = $($(t).coverage_build_jobs))))

.PHONY: coverage coverage-report

coverage:
	@echo "[coverage] $(words $(COVERAGE_TESTS)) tests under Verilator, $(JOBS) runs at a time, goal $(COVERAGE_GOAL)%"
	@mkdir -p $(COVERAGE_DIR); rm -f $(COVERAGE_RESULTS); date +%s > $(COVERAGE_DIR)/start
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k $(SUBMAKE_JOBS) $(COVERAGE_RESULTS) || true
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory coverage-report

# Report again from the data of the last run
coverage-report:
	@$(PYTHON) dv/coverage/report.py --build-dir $(COVERAGE_DIR) --rtl-list $(RTL_LIST) \
	  --waivers $(COVERAGE_WAIVERS) --goal $(COVERAGE_GOAL) --merge-tool $(VERILATOR_COVERAGE) \
	  --known-issues $(KNOWN_ISSUES) --tests $(COVERAGE_TESTS)

# List the scenarios with the first seed, then run every seed of every scenario in a
# make of its own. A list that fails or is empty leaves a failed run without data,
# which fails the report.
define coverage_scenario_runs
dir=$(COVERAGE_DIR)/$(1); seed=$(firstword $(call test_seeds,$(1))); \
if ! grep -q no-build $$dir/build.code; then \
  code=0; \
  timeout --kill-after=10 $(call test_timeout,$(1)) $(call coverage_run,$(1),$$seed,list) +list=1 \
    > $$dir/scenarios.log 2>&1 || code=$$?; \
  scenarios=$$(sed -n 's/^scenario //p' $$dir/scenarios.log); \
  if [ $$code -ne 0 ] || [ -z "$$scenarios" ]; then \
    echo "[coverage] $(1): the harness listed no scenario"; \
    echo "seed $$seed $$(( code ? code : 1 )) 0 list" > $$dir/run-$$seed-list.code; \
    runs="$$runs $$dir/run-$$seed-list.code"; \
  else \
    for seed in $(call test_seeds,$(1)); do \
      for scenario in $$scenarios; do runs="$$runs $$dir/run-$$seed-$$scenario.code"; done; \
    done; \
    echo "[coverage] $(1): $$(echo $$scenarios | wc -w) scenarios, each a run of its own"; \
    $(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k $$runs || true; \
  fi; \
fi
endef

# Build once, then run every seed and part even after a failure and keep each exit
# code, as a line of the test's result. The report decides what fails the target.
$(COVERAGE_DIR)/%/build.code: FORCE
	@name=$*; dir=$(COVERAGE_DIR)/$*; start=$$(date +%s); \
	rm -rf $$dir; mkdir -p $$dir; echo $$start > $$dir/start; \
	echo "[coverage] $$name: build"; \
	if [ ! -f $(call test_list,$*) ]; then \
	  echo "missing $(call test_list,$*)" > $$dir/build.log; echo "build no-build" > $@; \
	elif ! { $(call coverage_build,$*); } > $$dir/build.log 2>&1; then \
	  echo "build no-build" > $@; \
	else \
	  echo "build $$(( $$(date +%s) - start ))" > $@; \
	fi; \
	echo "[coverage] $$name: build ended after $$(( $$(date +%s) - start )) s"

$(COVERAGE_DIR)/%.code: FORCE
	@test=$(patsubst %/,%,$(dir $*)); run=$(notdir $*); seed=$$(echo $$run | cut -d- -f2); \
	label=$$(echo $$run | cut -d- -f3-); dir=$(COVERAGE_DIR)/$$test; rm -f $@; \
	if grep -q no-build $$dir/build.code; then touch $@; exit 0; fi; \
	echo "[coverage] $$test: seed $$seed, $$label"; \
	code=0; start=$$(date +%s); \
	timeout --kill-after=10 $(call test_timeout,$(patsubst %/,%,$(dir $*))) \
	  $(call coverage_run,$(patsubst %/,%,$(dir $*)),$$seed,$$label) \
	  $(call coverage_option,$(lastword $(subst -, ,$*)),$(patsubst %/,%,$(dir $*))) \
	  > $$dir/run-$$seed-$$label.log 2>&1 || code=$$?; \
	echo "seed $$seed $$code $$(( $$(date +%s) - start )) $$label" > $@

$(COVERAGE_DIR)/%.result: FORCE
	@runs="$(filter-out %/build.code,$(filter %.code,$^))"; \
	$(if $($*.scenarios),$(call coverage_scenario_runs,$*);) \
	cat $(COVERAGE_DIR)/$*/build.code $$runs > $@; \
	printf '[coverage] %-44s %4ss  %s\n' "$*" "$$(( $$(date +%s) - $$(cat $(COVERAGE_DIR)/$*/start) ))" "$(COVERAGE_DIR)/$*"
