# Coverage

COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_WAIVERS ?= dv/coverage/waivers.txt
COVERAGE_GOAL ?= 90
COVERAGE_OPTIONS := --coverage-line --coverage-user
COVERAGE_RUN_JOBS ?= $(JOBS)
VERILATOR_COVERAGE ?= verilator_coverage

# Tests that the waiver file skips, with the top-level tests first, as they take longest to build
COVERAGE_SKIPPED := $(shell awk '$$1 == "skip" { print $$2 }' $(COVERAGE_WAIVERS) 2>/dev/null)
COVERAGE_TESTS ?= $(filter top/%,$(filter-out $(COVERAGE_SKIPPED),$(TESTS))) \
  $(filter-out top/% $(COVERAGE_SKIPPED),$(TESTS))
COVERAGE_RESULTS = $(foreach t,$(COVERAGE_TESTS),$(COVERAGE_DIR)/$(t).result)

# Split the top-level run by suite, so that its scenarios run side by side.
# Each scenario's seed follows from its place in the whole list, so the split
# runs exactly the scenarios of the ci suite, with the same seeds.
top/jr_top_ci.coverage_parts := +suite=flow +suite=commands +suite=corners +suite=stress \
  +suite=resets +suite=matrix +suite=random +suite=streaming

# Split the 16-row column test into its directed and random cases. With its
# streaming cases it took 420 s of CPU a seed under coverage, and a loaded
# machine gives a run half a core, so even the rest would pass the test limit.
unit/core_col/tb_core_col.coverage_parts := +group=directed +group=random

# A C++ harness never writes the counts itself, so a bound writer does it from each model's final step
coverage_writer = dv/coverage/jr_coverage_writer.sv $(3)/coverage_bind.sv dv/coverage/jr_coverage_writer.cpp
coverage_build_sv = $(call verilator_build_sv,$(1),$(2),$(3)) $(COVERAGE_OPTIONS)
coverage_build_cpp = echo "bind $(2) jr_coverage_writer u_coverage_writer ();" > $(3)/coverage_bind.sv && \
  $(call verilator_build_cpp,$(1),$(2),$(3)) $(COVERAGE_OPTIONS) $(coverage_writer)
coverage_run_sv = $(call verilator_run_sv,$(1),$(2),$(3),$(4)) +verilator+coverage+file+$(3)/seed-$(4)-$(5).dat
coverage_run_cpp = env COVERAGE_PREFIX=$(3)/seed-$(4)-$(5) $(call verilator_run_cpp,$(1),$(2),$(3),$(4))

coverage_kind = $(call test_kind,$(1))
coverage_build = $(call coverage_build_$(call coverage_kind,$(1)),$(call test_list,$(1)),$(call test_top,$(1)),$(COVERAGE_DIR)/$(1))
coverage_run = $(call coverage_run_$(call coverage_kind,$(1)),$(call test_list,$(1)),$(call test_top,$(1)),$(COVERAGE_DIR)/$(1),$(2),$(3))

.PHONY: coverage coverage-report

coverage:
	@echo "[coverage] $(words $(COVERAGE_TESTS)) tests under Verilator, $(JOBS) at a time, goal $(COVERAGE_GOAL)%"
	@mkdir -p $(COVERAGE_DIR); rm -f $(COVERAGE_RESULTS); date +%s > $(COVERAGE_DIR)/start
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory -k -j $(JOBS) $(COVERAGE_RESULTS) || true
	@$(MAKE) -f $(firstword $(MAKEFILE_LIST)) --no-print-directory coverage-report

# Report again from the data of the last run
coverage-report:
	@$(PYTHON) dv/coverage/report.py --build-dir $(COVERAGE_DIR) --rtl-list $(RTL_LIST) \
	  --waivers $(COVERAGE_WAIVERS) --goal $(COVERAGE_GOAL) --merge-tool $(VERILATOR_COVERAGE) \
	  --known-issues $(KNOWN_ISSUES) --tests $(COVERAGE_TESTS)

# Build once, then run every seed even after a failure and keep each exit code.
# Seeds and parts run side by side, up to COVERAGE_RUN_JOBS at a time, and the
# report decides what fails the target.
$(COVERAGE_DIR)/%.result: FORCE
	@name=$*; dir=$(COVERAGE_DIR)/$*; start=$$(date +%s); \
	rm -rf $$dir; mkdir -p $$dir; rm -f $@; \
	echo "[coverage] $$name: build"; \
	if [ ! -f $(call test_list,$*) ]; then \
	  echo "missing $(call test_list,$*)" > $$dir/build.log; echo "build no-build" > $@.part; \
	elif ! { $(call coverage_build,$*); } > $$dir/build.log 2>&1; then \
	  echo "build no-build" > $@.part; \
	else \
	  echo "build $$(( $$(date +%s) - start ))" > $@.part; \
	  for seed in $(call test_seeds,$*); do \
	    for part in $(or $($*.coverage_parts),all); do \
	      label=$${part##*=}; \
	      option=$$([ "$$part" = all ] || echo "$$part"); \
	      echo "[coverage] $$name: seed $$seed, $$label"; \
	      ( code=0; run_start=$$(date +%s); \
	        timeout --kill-after=10 $(call test_timeout,$*) $(call coverage_run,$*,$$seed,$$label) $$option \
	          > $$dir/run-$$seed-$$label.log 2>&1 || code=$$?; \
	        echo "seed $$seed $$code $$(( $$(date +%s) - run_start )) $$label" >> $@.part ) & \
	      while [ "$$(jobs -rp | wc -l)" -ge $(COVERAGE_RUN_JOBS) ]; do wait -n || true; done; \
	    done; \
	  done; \
	  wait; \
	fi; \
	mv $@.part $@; \
	printf '[coverage] %-44s %4ss  %s\n' "$$name" "$$(( $$(date +%s) - start ))" "$$dir"
