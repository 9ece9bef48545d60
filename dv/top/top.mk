# Top-level harness: long statistical runs and the receiver self-test
#
# make -f dv/top/top.mk top-efficiency        design point on the 2 x 96 slice on EFFICIENCY_SEEDS side by side, with
#                                             the fill histograms of entries and slot rows (TOA=1: ToA on, CLUSTER=1:
#                                             cluster compression on)
# make -f dv/top/top.mk top-efficiency-table  latency and rate table on the 2 x 96 slice
# make -f dv/top/top.mk top-full              design point on the full 50 x 96 matrix, counters read back as monitor words
# make -f dv/top/top.mk top-full-latency      read-to-last-block percentile over FULL_SEEDS run side by side
# make -f dv/top/top.mk model-stats           reference model alone at the design point (MODEL_SIZE=50x96)
# make -f dv/top/top.mk hit-data-table        bits per hit and lane load of the model alone with and without ToA and
#                                             cluster compression, beside the chip's design-point runs
# make -f dv/top/top.mk slot-pool-table       slot pool loss with ToA from the hits per entry of the model alone
# make -f dv/top/top.mk compare-events        chip events of a design-point run against the model alone
# make -f dv/top/top.mk top-suite SUITE=flow  one CI suite (flow, commands, corners, stress, resets, matrix, random,
#                                             streaming, toa, cluster)
# make -f dv/top/top.mk top-stream-random     long random streaming mix on RANDOM_SEEDS, outside CI
# make -f dv/top/top.mk top-reset-sweeps      reset phase sweeps of suite streaming_long, outside CI
# make -f dv/top/top.mk top-stream-sweeps      the other scenarios of suite streaming_long, outside CI
# make -f dv/top/top.mk top-full-scenario     every pixel of the full 50 x 96 matrix hit in one triggered BC
#                                             (FULL_SCENARIO=bottom_band_bc_full_chip: the two lowest region rows)
# make -f dv/top/top.mk top-wide-scenario     every pixel of a 50 x 8 matrix hit in one BC under 1 MHz random triggers
# make -f dv/top/top.mk top-tall-scenario     the same on the 2 x 96 slice (TOA=1 for both: with ToA on, CLUSTER=1:
#                                             with cluster compression on)
# make -f dv/top/top.mk top-selftest          lane receiver against a reference transmitter
#
# SIM=verilator or the team simulator (the default, see tools/). The 2 x 96
# slice needs more memory than 24 GiB to build with Verilator, so builds of
# large slices run under a memory limit and fail alone.

SHELL := /bin/bash
.SHELLFLAGS := -eo pipefail -c

BUILD_DIR ?= build
BUILD_JOBS ?= 2
VERILATOR ?= verilator
CXX ?= g++
SEED ?= 1
SUITE ?= flow
TOP_DIR := $(BUILD_DIR)/top
MEMORY_LIMIT_KB ?= 10000000

# Build the full matrix under a higher limit, as the simulator cannot write its image within 10 GB
FULL_MEMORY_LIMIT_KB ?= 20000000
TABLE_JOBS ?= 2
TABLE_POINTS ?= dv/top/stats/efficiency_points.csv
TABLE_SELECT ?=
DESIGN_POINT_BCS ?= 20000
FULL_BCS ?= 1000
FULL_SEEDS ?= 1 2 3 4 5
FULL_BUILD ?= 1
FULL_NICE ?= 10
MODEL_SIZE ?= 50x96
MODEL_BCS ?= 20000
EFFICIENCY_SEEDS ?= $(SEED)
EFFICIENCY_NICE ?= 5

# TOA=1 writes TOT_CTRL.toa and CLUSTER=1 writes ENC_CTRL.cluster at the start of the statistical runs and of
# the model alone, and their files carry -toa, -cluster or -toa-cluster in their names
TOA ?= 0
CLUSTER ?= 0
RUN_OPTIONS := $(if $(filter 1,$(TOA)),+toa=1) $(if $(filter 1,$(CLUSTER)),+cluster=1)
RUN_SUFFIX := $(if $(filter 1,$(TOA)),-toa)$(if $(filter 1,$(CLUSTER)),-cluster)
SCENARIO_SUFFIX := $(if $(filter 1,$(TOA)),_toa)$(if $(filter 1,$(CLUSTER)),_cluster)

-include tools/tools.mk
SIM ?= $(TEAM_SIM)
verilator_build_cpp ?= $(VERILATOR) --assert --timescale 1ns/1ps -Wno-fatal -j $(BUILD_JOBS) \
  --cc --exe --build -f $(1) --top-module $(2) -Mdir $(3)/obj -o sim
verilator_run_cpp ?= $(3)/obj/sim +verilator+seed+$(4) +verilator+rand+reset+2 +seed=$(4)

# Build with the time it took, under the memory limit or the one given as the third argument
TOP_BUILD = mkdir -p $(TOP_DIR)/$(SIM)/$(2) && ulimit -v $(or $(3),$(MEMORY_LIMIT_KB)) && start=$$(date +%s) && \
  { $(call $(SIM)_build_cpp,$(1),jr_top,$(TOP_DIR)/$(SIM)/$(2)) > $(TOP_DIR)/$(SIM)/$(2)/build.log 2>&1; \
    status=$$?; echo "build of $(2): exit $$status after $$(( $$(date +%s) - start )) s"; exit $$status; }
TOP_RUN = ulimit -v $(MEMORY_LIMIT_KB) && $(call $(SIM)_run_cpp,$(1),jr_top,$(TOP_DIR)/$(SIM)/$(2),$(SEED))

.PHONY: top-efficiency top-efficiency-table top-full top-full-latency top-full-latency-report model-stats \
  compare-events top-suite top-selftest top-full-scenario top-wide-scenario top-tall-scenario

# One process per seed of EFFICIENCY_SEEDS, all side by side on one build, then the merged efficiency with
# its lower bound and the slot-row fill against the slot pool computation
EFFICIENCY_LOG := $(TOP_DIR)/$(SIM)/jr_top_efficiency
.PHONY: top-efficiency-report slot-pool-table
top-efficiency:
	$(call TOP_BUILD,dv/top/jr_top_efficiency.f,jr_top_efficiency)
	printf '%s\n' $(EFFICIENCY_SEEDS) | xargs -P $(words $(EFFICIENCY_SEEDS)) -I{} sh -c \
	  'ulimit -v $(MEMORY_LIMIT_KB); nice -n $(EFFICIENCY_NICE) $(call $(SIM)_run_cpp,,jr_top,$(EFFICIENCY_LOG),{}) \
	   +bcs=$(DESIGN_POINT_BCS) $(RUN_OPTIONS) +events=$(EFFICIENCY_LOG)/events$(RUN_SUFFIX)-{}.csv \
	   +slots=$(EFFICIENCY_LOG)/slots$(RUN_SUFFIX)-{}.csv > $(EFFICIENCY_LOG)/run$(RUN_SUFFIX)-{}.log 2>&1; \
	   echo "seed {}: exit $$? $$(grep -h "^RESULT" $(EFFICIENCY_LOG)/run$(RUN_SUFFIX)-{}.log)"'
	$(MAKE) -f dv/top/top.mk top-efficiency-report

top-efficiency-report:
	python3 dv/top/stats/design_point_report.py $(foreach seed,$(EFFICIENCY_SEEDS),$(EFFICIENCY_LOG)/run$(RUN_SUFFIX)-$(seed).log)
	python3 dv/top/stats/slot_pool.py --check-fill chip_fill \
	  $(foreach seed,$(EFFICIENCY_SEEDS),$(EFFICIENCY_LOG)/slots$(RUN_SUFFIX)-$(seed).csv)

# One process per point, TABLE_JOBS at a time, then the table from their logs. TABLE_SELECT lists the
# point numbers to run (all by default), for example to split the table between two machines.
top-efficiency-table:
	$(call TOP_BUILD,dv/top/jr_top_efficiency_table.f,jr_top_efficiency_table)
	points=$$(grep -c '^[0-9]' $(TABLE_POINTS)); log=$(TOP_DIR)/$(SIM)/jr_top_efficiency_table; \
	select="$(TABLE_SELECT)"; [ -n "$$select" ] || select=$$(seq 0 $$((points - 1))); \
	printf '%s\n' $$select | xargs -P $(TABLE_JOBS) -I{} sh -c \
	  'ulimit -v $(MEMORY_LIMIT_KB); $(call $(SIM)_run_cpp,,jr_top,$(TOP_DIR)/$(SIM)/jr_top_efficiency_table,$(SEED)) \
	   +points=$(TABLE_POINTS) +point={} > '$$log'/point-{}-$(SEED).log 2>&1; \
	   echo "point {}: $$(tail -n 1 '$$log'/point-{}-$(SEED).log)"'; \
	python3 dv/top/stats/efficiency_table.py $(TABLE_POINTS) $$log/point-*-$(SEED).log

top-full:
	$(call TOP_BUILD,dv/top/stats/jr_top_full.f,jr_top_full,$(FULL_MEMORY_LIMIT_KB))
	$(call TOP_RUN,dv/top/stats/jr_top_full.f,jr_top_full) +bcs=$(FULL_BCS) +counters=0 \
	  +events=$(TOP_DIR)/$(SIM)/jr_top_full/events-$(SEED).csv 2>&1 | \
	  tee $(TOP_DIR)/$(SIM)/jr_top_full/run-$(SEED).log

# One process per seed, all side by side on one build, then the merged percentile. FULL_BUILD=0 reuses
# the build, so that more seeds can start while others still run on it.
FULL_LOG := $(TOP_DIR)/$(SIM)/jr_top_full
top-full-latency:
	$(if $(filter 0,$(FULL_BUILD)),@echo "using the build in $(FULL_LOG)",$(call TOP_BUILD,dv/top/stats/jr_top_full.f,jr_top_full,$(FULL_MEMORY_LIMIT_KB)))
	printf '%s\n' $(FULL_SEEDS) | xargs -P $(words $(FULL_SEEDS)) -I{} sh -c \
	  'ulimit -v $(MEMORY_LIMIT_KB); nice -n $(FULL_NICE) $(call $(SIM)_run_cpp,,jr_top,$(FULL_LOG),{}) \
	   +bcs=$(FULL_BCS) +counters=0 $(RUN_OPTIONS) +events=$(FULL_LOG)/events$(RUN_SUFFIX)-{}.csv \
	   > $(FULL_LOG)/run$(RUN_SUFFIX)-{}.log 2>&1; \
	   echo "seed {}: $$(tail -n 1 $(FULL_LOG)/run$(RUN_SUFFIX)-{}.log)"'
	$(MAKE) -f dv/top/top.mk top-full-latency-report

# Merge the event files of FULL_SEEDS, with the model's events of the same seeds when they exist
top-full-latency-report:
	python3 dv/top/stats/latency_percentile.py --chip $(foreach seed,$(FULL_SEEDS),$(FULL_LOG)/events$(RUN_SUFFIX)-$(seed).csv) \
	  --logs $(foreach seed,$(FULL_SEEDS),$(FULL_LOG)/run$(RUN_SUFFIX)-$(seed).log) \
	  --model $(wildcard $(foreach seed,$(FULL_SEEDS),$(MODEL_DIR)/events-50x96$(RUN_SUFFIX)-$(seed).csv))

# The reference model without the design, cycle-timed at the periphery. It draws the stimulus of the
# design-point runs of the same SEED, so its events pair one to one with theirs.
MODEL_DIR := $(BUILD_DIR)/model_stats
MODEL_SOURCES := dv/model/tools/model_stats.cpp dv/top/stats/statistics.cpp dv/top/command_source.cpp \
  dv/top/front_end.cpp dv/top/cluster_generator.cpp dv/top/register_map.cpp \
  dv/model/jr_model.cpp dv/model/jr_model_cluster.cpp dv/model/jr_model_column.cpp dv/model/jr_model_command.cpp \
  dv/model/jr_model_output.cpp dv/model/jr_model_region.cpp

$(MODEL_DIR)/model_stats: $(MODEL_SOURCES) $(wildcard dv/model/*.h dv/top/*.h dv/top/stats/*.h)
	@mkdir -p $(MODEL_DIR)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -Idv/top -o $@ $(MODEL_SOURCES)

model-stats: $(MODEL_DIR)/model_stats
	ulimit -v $(MEMORY_LIMIT_KB) && $(MODEL_DIR)/model_stats +size=$(MODEL_SIZE) +bcs=$(MODEL_BCS) $(RUN_OPTIONS) \
	  +seed=$$(( $(SEED) * 1000 )) +events=$(MODEL_DIR)/events-$(MODEL_SIZE)$(RUN_SUFFIX)-$(SEED).csv \
	  +slots=$(MODEL_DIR)/slots-$(MODEL_SIZE)$(RUN_SUFFIX)-$(SEED).csv 2>&1 | \
	  tee $(MODEL_DIR)/run-$(MODEL_SIZE)$(RUN_SUFFIX)-$(SEED).log

# Bits per hit and lane load: the model alone in the four layouts of ToA and clustering on MODEL_SIZE and
# SEED, two at a time, then the table with the chip's design-point runs of EFFICIENCY_SEEDS that have ended.
# HIT_DATA_MODEL=0 only prints the table from the logs there are.
HIT_DATA_MODEL ?= 1
HIT_DATA_SUFFIXES := none -toa -cluster -toa-cluster
hit_data_suffix = $(filter-out none,$(1))
.PHONY: hit-data-table
hit-data-table: $(MODEL_DIR)/model_stats
	$(if $(filter 0,$(HIT_DATA_MODEL)),,printf '%s\n' "0 0" "1 0" "0 1" "1 1" | xargs -P 2 -L 1 sh -c \
	  '$(MAKE) -s -f dv/top/top.mk model-stats TOA=$$0 CLUSTER=$$1 > /dev/null 2>&1; \
	   echo "model TOA=$$0 CLUSTER=$$1: exit $$?"')
	python3 dv/top/stats/design_point_report.py --hit-data \
	  $(foreach suffix,$(HIT_DATA_SUFFIXES),$(MODEL_DIR)/run-$(MODEL_SIZE)$(call hit_data_suffix,$(suffix))-$(SEED).log \
	    $(foreach seed,$(EFFICIENCY_SEEDS),$(EFFICIENCY_LOG)/run$(call hit_data_suffix,$(suffix))-$(seed).log))

# The table of README "Slot pool sizing with ToA": the model alone with ToA on at the design point on
# MODEL_SEEDS, then the hit-weighted loss over the hits per entry of their triggered entries
MODEL_SEEDS ?= 1 2
slot-pool-table: $(MODEL_DIR)/model_stats
	printf '%s\n' $(MODEL_SEEDS) | xargs -P 2 -I{} sh -c \
	  'ulimit -v $(MEMORY_LIMIT_KB); $(MODEL_DIR)/model_stats +size=$(MODEL_SIZE) +bcs=$(MODEL_BCS) +toa=1 +seed=$$(( {} * 1000 )) \
	   +slots=$(MODEL_DIR)/slots-$(MODEL_SIZE)-toa-{}.csv > $(MODEL_DIR)/run-$(MODEL_SIZE)-toa-{}.log 2>&1; \
	   echo "model seed {}: $$(tail -n 1 $(MODEL_DIR)/run-$(MODEL_SIZE)-toa-{}.log)"'
	python3 dv/top/stats/slot_pool.py --check-fill model_fill $(foreach seed,$(MODEL_SEEDS),$(MODEL_DIR)/slots-$(MODEL_SIZE)-toa-$(seed).csv)

# Chip events of a design-point run against the model's, e.g. COMPARE=jr_top_efficiency MODEL_SIZE=2x96
COMPARE ?= jr_top_efficiency
compare-events:
	python3 dv/top/stats/compare_events.py $(TOP_DIR)/$(SIM)/$(COMPARE)/events$(RUN_SUFFIX)-$(SEED).csv \
	  $(MODEL_DIR)/events-$(MODEL_SIZE)$(RUN_SUFFIX)-$(SEED).csv

# TEST=name runs that scenario alone, in its own log
TEST ?=
top-suite:
	$(call TOP_BUILD,dv/top/jr_top_ci.f,jr_top_ci)
	$(call TOP_RUN,dv/top/jr_top_ci.f,jr_top_ci) +suite=$(SUITE) $(if $(TEST),+test=$(TEST)) 2>&1 | \
	  tee $(TOP_DIR)/$(SIM)/jr_top_ci/run-$(or $(TEST),$(SUITE))-$(SEED).log

# Long random streaming mix outside CI, one scenario per seed of RANDOM_SEEDS on the CI build,
# RANDOM_JOBS at a time, then a line per seed and the count of failures. STREAM_BUILD=0 reuses the
# build, so that the mix and the sweeps can run side by side on one build.
RANDOM_SEEDS ?= $(shell seq 1 100)
RANDOM_JOBS ?= 2
RANDOM_NICE ?= 10
STREAM_BUILD ?= 1
RANDOM_LOG := $(TOP_DIR)/$(SIM)/jr_top_ci/stream-random
.PHONY: top-stream-random top-stream-sweeps
top-stream-random:
	$(if $(filter 0,$(STREAM_BUILD)),@echo "using the build in $(TOP_DIR)/$(SIM)/jr_top_ci",$(call TOP_BUILD,dv/top/jr_top_ci.f,jr_top_ci))
	@mkdir -p $(RANDOM_LOG)
	printf '%s\n' $(RANDOM_SEEDS) | xargs -P $(RANDOM_JOBS) -I{} sh -c \
	  'ulimit -v $(MEMORY_LIMIT_KB); nice -n $(RANDOM_NICE) $(call $(SIM)_run_cpp,,jr_top,$(TOP_DIR)/$(SIM)/jr_top_ci,$(SEED)) \
	   +test=stream_random_long_seed{} > $(RANDOM_LOG)/seed-{}.log 2>&1; \
	   echo "stream_random_long_seed{}: exit $$? $$(tail -n 1 $(RANDOM_LOG)/seed-{}.log)"' | tee $(RANDOM_LOG)/summary.txt
	passed=$$(grep -c 'exit 0 ' $(RANDOM_LOG)/summary.txt || true); \
	echo "top-stream-random: $$passed passed, $$(( $(words $(RANDOM_SEEDS)) - passed )) failed"; \
	[ "$$passed" -eq $(words $(RANDOM_SEEDS)) ]

# Every other scenario of suite streaming_long (the reset, monitor and timeout sweeps), RANDOM_JOBS at a
# time on the same build, then a line per scenario and the count of failures
STREAM_SWEEP_LOG := $(TOP_DIR)/$(SIM)/jr_top_ci/stream-sweeps
top-stream-sweeps:
	$(if $(filter 0,$(STREAM_BUILD)),@echo "using the build in $(TOP_DIR)/$(SIM)/jr_top_ci",$(call TOP_BUILD,dv/top/jr_top_ci.f,jr_top_ci))
	@mkdir -p $(STREAM_SWEEP_LOG)
	$(call $(SIM)_run_cpp,,jr_top,$(TOP_DIR)/$(SIM)/jr_top_ci,$(SEED)) +suite=streaming_long +list=1 | \
	  awk '$$1 == "scenario" && $$2 !~ /^stream_random_long_seed/ { print $$2 }' > $(STREAM_SWEEP_LOG)/names.txt
	xargs -P $(RANDOM_JOBS) -I{} sh -c \
	  'ulimit -v $(MEMORY_LIMIT_KB); nice -n $(RANDOM_NICE) $(call $(SIM)_run_cpp,,jr_top,$(TOP_DIR)/$(SIM)/jr_top_ci,$(SEED)) \
	   +test={} > $(STREAM_SWEEP_LOG)/{}.log 2>&1; echo "{}: exit $$? $$(tail -n 1 $(STREAM_SWEEP_LOG)/{}.log)"' \
	  < $(STREAM_SWEEP_LOG)/names.txt | tee $(STREAM_SWEEP_LOG)/summary.txt
	total=$$(wc -l < $(STREAM_SWEEP_LOG)/names.txt); passed=$$(grep -c 'exit 0 ' $(STREAM_SWEEP_LOG)/summary.txt || true); \
	echo "top-stream-sweeps: $$passed passed, $$(( total - passed )) failed"; [ "$$passed" -eq "$$total" ] && [ "$$total" -gt 0 ]

# Reset sweeps of suite streaming_long outside CI, one scenario per process on the CI build,
# SWEEP_JOBS at a time: matrix resets over every start and release phase in both modes, short matrix
# resets, and periphery resets of SWEEP_LENGTHS clk_480 cycles from every start phase in both modes.
# Then a line per scenario and the count of failures.
SWEEP_JOBS ?= 2
SWEEP_NICE ?= 10
SWEEP_LENGTHS ?= 2 12 30 36 44 48 52 60 72 96 120 180 240 360
SWEEP_PHASES := 0 1 2 3 4 5 6 7 8 9 10 11
SWEEP_SCENARIOS ?= stream_matrix_reset_phases matrix_reset_phases_triggered \
  $(foreach length,4 8 12 24,stream_matrix_reset_cycles$(length)) periphery_reset_cycles2_triggered \
  $(foreach length,$(SWEEP_LENGTHS),stream_periphery_reset_cycles$(length) \
    $(foreach phase,$(SWEEP_PHASES),stream_periphery_reset_cycles$(length)_phase$(phase) \
      periphery_reset_cycles$(length)_triggered_phase$(phase)))
SWEEP_LOG := $(TOP_DIR)/$(SIM)/jr_top_ci/reset-sweeps
.PHONY: top-reset-sweeps
top-reset-sweeps:
	$(call TOP_BUILD,dv/top/jr_top_ci.f,jr_top_ci)
	@mkdir -p $(SWEEP_LOG)
	printf '%s\n' $(SWEEP_SCENARIOS) | xargs -P $(SWEEP_JOBS) -I{} sh -c \
	  'ulimit -v $(MEMORY_LIMIT_KB); nice -n $(SWEEP_NICE) $(call $(SIM)_run_cpp,,jr_top,$(TOP_DIR)/$(SIM)/jr_top_ci,$(SEED)) \
	   +test={} > $(SWEEP_LOG)/{}.log 2>&1; \
	   echo "{}: exit $$? $$(tail -n 1 $(SWEEP_LOG)/{}.log)"' | tee $(SWEEP_LOG)/summary.txt
	failed=$$(grep -c -v 'exit 0 ' $(SWEEP_LOG)/summary.txt || true); \
	echo "top-reset-sweeps: $$(( $(words $(SWEEP_SCENARIOS)) - failed )) passed, $$failed failed"; [ "$$failed" -eq 0 ]

# Scenarios of the full suite on the full matrix, at about 1 BC per second
FULL_SCENARIO ?= whole_matrix_bc_full_chip
top-full-scenario:
	$(call TOP_BUILD,dv/top/jr_top_full_scenarios.f,jr_top_full_scenarios,$(FULL_MEMORY_LIMIT_KB))
	$(call TOP_RUN,dv/top/jr_top_full_scenarios.f,jr_top_full_scenarios) +test=$(FULL_SCENARIO) 2>&1 | \
	  tee $(TOP_DIR)/$(SIM)/jr_top_full_scenarios/run-$(FULL_SCENARIO)-$(SEED).log

# The whole-matrix event under random triggers on the 50-column merge with
# every column full, and on the full-height slice with every segment full
# (TOA=1: with ToA on, four beats per region; CLUSTER=1: with cluster compression on)
WIDE_SCENARIO ?= whole_matrix_bc_random_triggers$(SCENARIO_SUFFIX)
top-wide-scenario:
	$(call TOP_BUILD,dv/top/jr_top_wide_scenarios.f,jr_top_wide_scenarios,$(FULL_MEMORY_LIMIT_KB))
	$(call TOP_RUN,dv/top/jr_top_wide_scenarios.f,jr_top_wide_scenarios) +test=$(WIDE_SCENARIO) 2>&1 | \
	  tee $(TOP_DIR)/$(SIM)/jr_top_wide_scenarios/run-$(WIDE_SCENARIO)-$(SEED).log

TALL_SCENARIO ?= whole_matrix_bc_random_triggers$(SCENARIO_SUFFIX)
top-tall-scenario:
	$(call TOP_BUILD,dv/top/jr_top_tall_scenarios.f,jr_top_tall_scenarios)
	$(call TOP_RUN,dv/top/jr_top_tall_scenarios.f,jr_top_tall_scenarios) +test=$(TALL_SCENARIO) 2>&1 | \
	  tee $(TOP_DIR)/$(SIM)/jr_top_tall_scenarios/run-$(TALL_SCENARIO)-$(SEED).log

top-selftest:
	@mkdir -p $(TOP_DIR)/selftest
	$(CXX) -std=c++17 -O2 -Wall -Wextra -DJR_RECEIVER_SELFTEST_MAIN -o $(TOP_DIR)/selftest/receiver_selftest \
	  dv/top/receiver_selftest.cpp dv/top/lane_receiver.cpp
	$(TOP_DIR)/selftest/receiver_selftest

# Streaming mode on the full matrix: four lanes, STREAM_FRAME-BC frames, latency STREAM_LATENCY. Every seed
# of STREAM_SEEDS runs side by side on one build (FULL_BUILD=0 reuses it), the model alone runs the same
# stimulus, and the report gives the efficiency with its lower bound, the counters and the frame latency.
# STREAM_LIST, STREAM_BUILD_NAME and STREAM_SIZE select a smaller build, for example
# STREAM_LIST=dv/top/jr_top_efficiency.f STREAM_BUILD_NAME=jr_top_efficiency STREAM_SIZE=2x96.
STREAM_LIST ?= dv/top/stats/jr_top_full.f
STREAM_BUILD_NAME ?= jr_top_full
STREAM_SIZE ?= 50x96
STREAM_SEEDS ?= 1 2 3 4
STREAM_BCS ?= 500
STREAM_RATE_KHZ ?= 4
STREAM_FRAME ?= 16
STREAM_LATENCY ?= 16
STREAM_LOG := $(TOP_DIR)/$(SIM)/$(STREAM_BUILD_NAME)
STREAM_OPTIONS = +stream=1 +frame=$(STREAM_FRAME) +latency=$(STREAM_LATENCY) $(RUN_OPTIONS)
STREAM_BUILD = $(if $(filter 0,$(FULL_BUILD)),@echo "using the build in $(STREAM_LOG)",$(call TOP_BUILD,$(STREAM_LIST),$(STREAM_BUILD_NAME),$(FULL_MEMORY_LIMIT_KB)))

# Chip run of one seed and rate, called as $(call STREAM_RUN,seed,rate,bcs,file stem)
STREAM_RUN = ulimit -v $(MEMORY_LIMIT_KB); nice -n $(FULL_NICE) $(call $(SIM)_run_cpp,,jr_top,$(STREAM_LOG),$(1)) \
  $(STREAM_OPTIONS) +rate_khz=$(2) +bcs=$(3) +events=$(STREAM_LOG)/$(4).csv > $(STREAM_LOG)/$(4).log 2>&1
# The model alone on the same stimulus
STREAM_MODEL = ulimit -v $(MEMORY_LIMIT_KB); $(MODEL_DIR)/model_stats +size=$(STREAM_SIZE) $(STREAM_OPTIONS) \
  +rate_khz=$(2) +bcs=$(3) +seed=$$(( $(1) * 1000 )) +events=$(MODEL_DIR)/$(4).csv > $(MODEL_DIR)/$(4).log 2>&1

.PHONY: top-full-stream top-full-stream-report model-stats-stream top-full-stream-scan top-full-stream-scan-report \
  model-stats-stream-scan

top-full-stream: $(MODEL_DIR)/model_stats
	$(STREAM_BUILD)
	printf '%s\n' $(STREAM_SEEDS) | xargs -P $(words $(STREAM_SEEDS)) -I{} sh -c \
	  '$(call STREAM_RUN,{},$(STREAM_RATE_KHZ),$(STREAM_BCS),stream-$(STREAM_RATE_KHZ)khz$(RUN_SUFFIX)-{}); \
	   echo "seed {}: $$(grep -h "^RESULT\|PASS with\|FAIL with" $(STREAM_LOG)/stream-$(STREAM_RATE_KHZ)khz$(RUN_SUFFIX)-{}.log | tr "\n" " ")"'
	$(MAKE) -f dv/top/top.mk model-stats-stream top-full-stream-report

model-stats-stream: $(MODEL_DIR)/model_stats
	printf '%s\n' $(STREAM_SEEDS) | xargs -P 2 -I{} sh -c \
	  '$(call STREAM_MODEL,{},$(STREAM_RATE_KHZ),$(STREAM_BCS),stream-$(STREAM_SIZE)-$(STREAM_RATE_KHZ)khz$(RUN_SUFFIX)-{}); \
	   echo "model seed {}: $$(tail -n 1 $(MODEL_DIR)/stream-$(STREAM_SIZE)-$(STREAM_RATE_KHZ)khz$(RUN_SUFFIX)-{}.log)"'

top-full-stream-report:
	python3 dv/top/stats/stream_report.py summary \
	  $(foreach seed,$(STREAM_SEEDS),--chip $(STREAM_LOG)/stream-$(STREAM_RATE_KHZ)khz$(RUN_SUFFIX)-$(seed) \
	    --model $(MODEL_DIR)/stream-$(STREAM_SIZE)-$(STREAM_RATE_KHZ)khz$(RUN_SUFFIX)-$(seed))

# Rate scan: one chip process per rate of SCAN_RATES, SCAN_JOBS at a time, SCAN_BCS BCs of clusters each, on
# seed SEED, then the model alone on the same stimulus and over SCAN_MODEL_BCS BCs, and the highest rate at
# which 99% holds. A finished chip run of the same seed, rate and length, such as one of top-full-stream, is
# reused. Past the output's capacity, hits are lost only once every tag is pending, which takes thousands
# of BCs, so the long model runs show what the chip runs are too short to reach.
SCAN_RATES ?= 4 5 6 7
SCAN_BCS ?= $(STREAM_BCS)
SCAN_JOBS ?= 4
SCAN_MODEL_BCS ?= 40000
top-full-stream-scan: $(MODEL_DIR)/model_stats
	$(STREAM_BUILD)
	printf '%s\n' $(SCAN_RATES) | xargs -P $(SCAN_JOBS) -I{} sh -c \
	  'if grep -qs "^RESULT.* traffic_bcs=$(SCAN_BCS) " $(STREAM_LOG)/stream-{}khz$(RUN_SUFFIX)-$(SEED).log; then \
	     echo "{} kHz: a finished run of $(SCAN_BCS) BCs is reused"; \
	   else $(call STREAM_RUN,$(SEED),{},$(SCAN_BCS),stream-{}khz$(RUN_SUFFIX)-$(SEED)); fi; \
	   echo "{} kHz: $$(grep -h "^RESULT\|PASS with\|FAIL with" $(STREAM_LOG)/stream-{}khz$(RUN_SUFFIX)-$(SEED).log | tr "\n" " ")"'
	$(MAKE) -f dv/top/top.mk model-stats-stream-scan top-full-stream-scan-report

model-stats-stream-scan: $(MODEL_DIR)/model_stats
	printf '%s\n' $(SCAN_RATES) | xargs -P 2 -I{} sh -c \
	  '$(call STREAM_MODEL,$(SEED),{},$(SCAN_BCS),stream-$(STREAM_SIZE)-{}khz$(RUN_SUFFIX)-$(SEED)); \
	   $(call STREAM_MODEL,$(SEED),{},$(SCAN_MODEL_BCS),stream-long-$(STREAM_SIZE)-{}khz$(RUN_SUFFIX)-$(SEED)); \
	   echo "model {} kHz: $$(tail -n 1 $(MODEL_DIR)/stream-long-$(STREAM_SIZE)-{}khz$(RUN_SUFFIX)-$(SEED).log)"'

top-full-stream-scan-report:
	python3 dv/top/stats/stream_report.py scan \
	  $(foreach rate,$(SCAN_RATES),--chip $(STREAM_LOG)/stream-$(rate)khz$(RUN_SUFFIX)-$(SEED) \
	    --model $(MODEL_DIR)/stream-$(STREAM_SIZE)-$(rate)khz$(RUN_SUFFIX)-$(SEED) \
	    --long $(MODEL_DIR)/stream-long-$(STREAM_SIZE)-$(rate)khz$(RUN_SUFFIX)-$(SEED))
