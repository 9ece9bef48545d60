# Gate-level tests with the team tools
#
# The Makefile includes this file after synth.mk, whose synth_run macro and
# pnr-* settings it uses. doc/gate_level.rst describes the tests.

SHELL := /bin/bash
BUILD_DIR ?= build
BUILD_JOBS ?= 2
POPPY ?= poppy
FLOW_HOME ?= /opt/orfs/flow

NETLIST_DIR := $(BUILD_DIR)/netlist
NETLIST_SEED ?= 1

# Sub-makes read this file too, also when it was given with -f beside the Makefile
NETLIST_MAKE = $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
  $(if $(filter tools/netlist.mk,$(shell cat $(firstword $(MAKEFILE_LIST)))),,-f tools/netlist.mk)

# Slice netlist for the reset test: that of netlist-synth-slice where it was
# run, else that of make synth-slice
SLICE_NETLIST ?= $(firstword $(wildcard $(NETLIST_DIR)/synth/slice/net.v) $(BUILD_DIR)/synth/slice/net.v)

# Periphery units whose netlists replace their RTL in the harness runs: synth
# (synthesized here at the slice size) or routed (6_final.v of make pnr)
NETLIST_STAGE ?= synth
NETLIST_UNITS ?= jr_bx_timer jr_cmd jr_trig jr_cfg jr_cal
# The encoder can join them (NETLIST_UNITS="... jr_enc"), so that the cluster stage runs as gates
NETLIST_RTL_OUT := $(subst $(space),|,$(patsubst jr_%,%,$(strip $(NETLIST_UNITS))))
NETLIST_CHECKERS_OUT := cmd|trig|cfg|cal|tmr_reg$(if $(filter jr_enc,$(NETLIST_UNITS)),|enc|enc_pack|enc_cluster)
NETLIST_SCENARIO ?= e2e_low_rate_4_lanes
# Time-of-arrival, streaming and cluster compression scenarios run on the same build, each as a
# step of its own
NETLIST_TOA_SCENARIOS ?= toa_layout_writes_1_lane
NETLIST_STREAM_SCENARIOS ?= stream_frame16_4_lanes stream_last_window_frame16
NETLIST_CLUSTER_SCENARIOS ?= cluster_design_point_4_lanes cluster_writes_during_traffic_1_lane

CELL_MODEL_DIR := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS := $(sort $(wildcard $(CELL_MODEL_DIR)/*RVT*.v)) $(CELL_MODEL_DIR)/empty.v

PERIPH_DIR := $(NETLIST_DIR)/periph
RESET_DIR := $(NETLIST_DIR)/reset
RESULTS := $(NETLIST_DIR)/results.txt

# Each step appends "name result seconds" to the results file
# $(call netlist_result,name,command)
define netlist_result
start=$$(date +%s); set +e; $(2); code=$$?; set -e; \
seconds=$$(( $$(date +%s) - start )); result=$$([ $$code -eq 0 ] && echo pass || echo fail); \
sed -i '/^$(1) /d' $(RESULTS) 2>/dev/null || true; echo "$(1) $$result $$seconds" >> $(RESULTS); \
echo "[netlist] $(1): $$result in $$seconds s"; [ $$code -eq 0 ]
endef

.PHONY: netlist-test netlist-table netlist-reset netlist-synth netlist-prepare netlist-flow \
  netlist-upset netlist-upset-build netlist-upset-single netlist-upset-double-latency \
  netlist-upset-double-tag netlist-upset-rtl netlist-synth-slice netlist-upset-double-bcid \
  netlist-upset-double-queue netlist-upset-double-start netlist-upset-double-timestamp \
  netlist-upset-stream netlist-upset-double-stream-latency netlist-upset-double-frame-info

# ------------------------------------------------------------------------------
# Netlists

$(foreach unit,$(NETLIST_UNITS),$(eval .PHONY: netlist-synth-$(unit)))
$(foreach unit,$(NETLIST_UNITS),$(eval netlist-synth-$(unit): ; \
  $$(call synth_run,pnr-$(unit),$(NETLIST_DIR)/synth/$(unit))))

netlist-synth: $(if $(filter synth,$(NETLIST_STAGE)),$(addprefix netlist-synth-,$(NETLIST_UNITS)))

# The 2 x 8 slice, about 25 minutes on two threads; use it with
# SLICE_NETLIST=$(NETLIST_DIR)/synth/slice/net.v
netlist-synth-slice:
	$(call synth_run,slice,$(NETLIST_DIR)/synth/slice)

$(BUILD_DIR)/synth/slice/net.v:
	$(MAKE) --no-print-directory synth-slice

netlist_source = $(if $(filter routed,$(NETLIST_STAGE)),$(BUILD_DIR)/synth/pnr/$(1)/flow/results/asap7/jigsaw_roc/$(1)/6_final.v,$(NETLIST_DIR)/synth/$(1)/net.v)

# Rename the netlist modules apart, and list the RTL that is left around them,
# packages included. jr_cfg takes a shell, because its unpacked column ports are
# flat in the netlist.
netlist-prepare: netlist-synth
	@mkdir -p $(PERIPH_DIR)
	@echo "[netlist] periphery netlists ($(NETLIST_STAGE)): $(NETLIST_UNITS)"
	@$(foreach unit,$(NETLIST_UNITS),python3 dv/netlist/prepare_netlist.py $(call netlist_source,$(unit)) \
	  $(PERIPH_DIR)/$(unit).v --top $(unit) $(if $(filter jr_cfg,$(unit)),--top-name jr_cfg_netlist) &&) true
	@grep -v -P 'periph/jr_($(NETLIST_RTL_OUT))(?![a-z_]*_pkg\.sv)[a-z_]*\.sv|lib/jr_tmr_(copy|reg)\.sv' \
	  rtl/jr_rtl.f > $(PERIPH_DIR)/rtl.f
	@grep -v -E 'sva/jr_($(NETLIST_CHECKERS_OUT))_chk\.sv' rtl/jr_sva.f >> $(PERIPH_DIR)/rtl.f
	@printf '%s\n' dv/netlist/cells.vlt $(CELL_MODELS) \
	  dv/netlist/jr_cfg_shell.sv $(addprefix $(PERIPH_DIR)/,$(addsuffix .v,$(NETLIST_UNITS))) > $(PERIPH_DIR)/netlist.f

# ------------------------------------------------------------------------------
# Reset from X on the slice netlist, in four states

netlist-reset: $(SLICE_NETLIST)
	@mkdir -p $(RESET_DIR)
	@echo "[netlist] reset from X on $(SLICE_NETLIST)"
	@python3 dv/netlist/box_models.py $(SLICE_NETLIST) $(RESET_DIR)/boxes.sv
	@{ printf '%s\n' $(CELL_MODELS) $(SLICE_NETLIST) $(RESET_DIR)/boxes.sv rtl/pkg/jr_pkg.sv \
	  rtl/lib/jr_ram_1r1w_sync.sv dv/netlist/tb_jr_top_reset.sv; \
	  grep -q -m1 '^ *fakeregfile_128x64 ' $(SLICE_NETLIST) && echo dv/netlist/fakeregfile_128x64.sv; true; \
	  } > $(RESET_DIR)/files.f
	@$(call netlist_result,reset,$(POPPY) sim --timescale 1ns/1ps -nospecify -f $(RESET_DIR)/files.f \
	  --top tb_jr_top_reset --seed $(NETLIST_SEED) --status $(RESET_DIR)/status.txt --status-ended \
	  > $(RESET_DIR)/run.log 2>&1; code=$$?; grep -E '^\[reset\]|ERROR|FATAL' $(RESET_DIR)/run.log | head -20; \
	  grep -q '^1 passed. 0 failed' $(RESET_DIR)/run.log && [ $$code -eq 0 ])

# ------------------------------------------------------------------------------
# One top-level scenario with the periphery netlists

netlist-flow: netlist-prepare
	@rm -rf $(PERIPH_DIR)/flow && mkdir -p $(PERIPH_DIR)/flow
	@echo "[netlist] building the harness with the periphery netlists"
	@$(call netlist_result,flow-build,$(call poppy_netlist_build,dv/netlist/jr_top_periph_flow.f,$(PERIPH_DIR)/flow) \
	  > $(PERIPH_DIR)/flow/build.log 2>&1)
	@failed=; echo "[netlist] scenario $(NETLIST_SCENARIO)"; \
	$(call netlist_result,flow,$(PERIPH_DIR)/flow/obj/sim +seed=$(NETLIST_SEED) +test=$(NETLIST_SCENARIO) \
	  2>&1 | tee $(PERIPH_DIR)/flow/run.log | grep --line-buffered -E '^===|ERROR|passed'; \
	  [ $${PIPESTATUS[0]} -eq 0 ]) || failed=1; \
	$(foreach scenario,$(NETLIST_TOA_SCENARIOS),echo "[netlist] time-of-arrival scenario $(scenario)"; \
	  $(call netlist_result,flow-$(scenario),$(PERIPH_DIR)/flow/obj/sim +seed=$(NETLIST_SEED) +test=$(scenario) \
	  2>&1 | tee $(PERIPH_DIR)/flow/$(scenario).log | grep --line-buffered -E '^===|ERROR|passed'; \
	  [ $${PIPESTATUS[0]} -eq 0 ]) || failed=1;) \
	$(foreach scenario,$(NETLIST_STREAM_SCENARIOS),echo "[netlist] streaming scenario $(scenario)"; \
	  $(call netlist_result,flow-$(scenario),$(PERIPH_DIR)/flow/obj/sim +seed=$(NETLIST_SEED) +test=$(scenario) \
	  2>&1 | tee $(PERIPH_DIR)/flow/$(scenario).log | grep --line-buffered -E '^===|ERROR|passed'; \
	  [ $${PIPESTATUS[0]} -eq 0 ]) || failed=1;) \
	$(foreach scenario,$(NETLIST_CLUSTER_SCENARIOS),echo "[netlist] cluster compression scenario $(scenario)"; \
	  $(call netlist_result,flow-$(scenario),$(PERIPH_DIR)/flow/obj/sim +seed=$(NETLIST_SEED) +test=$(scenario) \
	  2>&1 | tee $(PERIPH_DIR)/flow/$(scenario).log | grep --line-buffered -E '^===|ERROR|passed'; \
	  [ $${PIPESTATUS[0]} -eq 0 ]) || failed=1;) \
	[ -z "$$failed" ]

poppy_netlist_build = $(POPPY) verilate --cc --exe --build --assert -j $(BUILD_JOBS) --timescale 1ns/1ps \
  -f $(1) -f $(PERIPH_DIR)/rtl.f -f $(PERIPH_DIR)/netlist.f --top-module jr_top -Mdir $(2)/obj -o sim

# ------------------------------------------------------------------------------
# Forced upsets with the periphery netlists: one copy must change nothing, and
# two copies must be seen

# Build the upset runs with Verilator. Since each copy has its own voter, poppy
# crashes with a segmentation fault at the first VPI force on these netlists.
# The flip-flops of the kit are replaced by dv/netlist/flip_flops.v, because
# Verilator lets them race with each other at a clock edge. The model is
# compiled without optimization, which keeps the build of about 280 MB of
# generated C++ near 8 minutes.
VERILATOR ?= verilator
UPSET_DIR := $(PERIPH_DIR)/upset
upset_build = $(VERILATOR) --cc --exe --build --assert -j $(BUILD_JOBS) --timescale 1ns/1ps \
  -Wno-fatal -Wno-SPECIFYIGN -Wno-lint -Wno-style -MAKEFLAGS OPT_FAST=-O0 \
  -f $(1) -f $(PERIPH_DIR)/rtl.f -f $(2)/netlist.f --top-module jr_top -Mdir $(2)/obj -o sim

# Fail a run with an error before its first upset. A negative control passes on
# errors, so such a run would otherwise pass without showing the upset.
upset_run = $(call netlist_result,$(1),$(UPSET_DIR)/obj/sim +verilator+seed+$(NETLIST_SEED) \
  +verilator+rand+reset+2 +seed=$(NETLIST_SEED) $(2) \
  > $(UPSET_DIR)/$(1).log 2>&1; code=$$?; { grep -E '\] (found|upset|after|repaired|outvoted)' $(UPSET_DIR)/$(1).log; \
  grep -m3 ERROR $(UPSET_DIR)/$(1).log; grep -E '\] (PASS|FAIL)|change was|passed' $(UPSET_DIR)/$(1).log; } \
  | sed 's/^/  /'; \
  if sed '/\] upset /q' $(UPSET_DIR)/$(1).log | grep -q ERROR; then \
    echo "  [netlist] $(1): an error before the first upset fails the run"; code=1; fi; \
  [ $$code -eq 0 ])

# The build reaches about 11 GB, so on a shared machine it waits until that much
# and 3 GB more are available, for at most UPSET_MEMORY_WAIT seconds
UPSET_BUILD_GB ?= 14
UPSET_MEMORY_WAIT ?= 3600
wait_for_memory = waited=0; \
  while available=$$(awk '/^MemAvailable:/ { print int($$2 / 1048576) }' /proc/meminfo); \
    [ $$available -lt $(1) ] && [ $$waited -lt $(2) ]; do \
    [ $$(( waited % 300 )) -eq 0 ] && echo "[netlist] waiting for $(1) GB of memory, $$available GB available"; \
    sleep 30; waited=$$(( waited + 30 )); \
  done; \
  echo "[netlist] $$available GB of memory available after $$waited s, $(1) GB needed"; [ $$available -ge $(1) ]

netlist-upset-build: netlist-prepare
	@rm -rf $(UPSET_DIR) && mkdir -p $(UPSET_DIR)
	@$(call wait_for_memory,$(UPSET_BUILD_GB),$(UPSET_MEMORY_WAIT))
	@echo "[netlist] building the upset test with the periphery netlists"
	@sed -e '/_SEQ_/d' -e 's#^dv/netlist/cells.vlt$$#&\ndv/netlist/flip_flops.v#' $(PERIPH_DIR)/netlist.f \
	  > $(UPSET_DIR)/netlist.f
	@$(call netlist_result,upset-build,$(call upset_build,dv/netlist/jr_top_periph_upset.f,$(UPSET_DIR)) \
	  > $(UPSET_DIR)/build.log 2>&1)

netlist-upset-single: netlist-upset-build
	@echo "[netlist] upset one copy of a LATENCY bit, a tag state bit, every trigger register and each command, timer and calibration register"
	@$(call upset_run,upset-single,+upset_copies=1 +upset_site=all)

netlist-upset-double-latency: netlist-upset-build
	@echo "[netlist] negative control: upset two copies of the LATENCY bit"
	@$(call upset_run,upset-double-latency,+upset_copies=2 +upset_site=latency)

netlist-upset-double-tag: netlist-upset-build
	@echo "[netlist] negative control: upset two copies of the tag state bit"
	@$(call upset_run,upset-double-tag,+upset_copies=2 +upset_site=tag_state)

# Trigger unit: BCID counter, a queued read and a tag start time
netlist-upset-double-bcid: netlist-upset-build
	@echo "[netlist] negative control: upset two copies of a BCID counter bit"
	@$(call upset_run,upset-double-bcid,+upset_copies=2 +upset_site=bcid)

netlist-upset-double-queue: netlist-upset-build
	@echo "[netlist] negative control: upset two copies of the tag of a queued read"
	@$(call upset_run,upset-double-queue,+upset_copies=2 +upset_site=queue_entry)

netlist-upset-double-start: netlist-upset-build
	@echo "[netlist] negative control: upset two copies of a tag start time bit"
	@$(call upset_run,upset-double-start,+upset_copies=2 +upset_site=tag_start)

# Command path and timer: the timestamp counter
netlist-upset-double-timestamp: netlist-upset-build
	@echo "[netlist] negative control: upset two copies of a timestamp bit"
	@$(call upset_run,upset-double-timestamp,+upset_copies=2 +upset_site=timestamp)

# Streaming mode: one copy of every streaming register while a stream runs, and
# two copies of the latency in force and of a running frame's length code
netlist-upset-stream: netlist-upset-build
	@echo "[netlist] upset one copy of every streaming register and of a running frame's tag table fields"
	@$(call upset_run,upset-stream,+upset_copies=1 +upset_site=stream)

netlist-upset-double-stream-latency: netlist-upset-build
	@echo "[netlist] negative control: upset two copies of a bit of the latency in force while streaming"
	@$(call upset_run,upset-double-stream-latency,+upset_copies=2 +upset_site=stream_latency)

netlist-upset-double-frame-info: netlist-upset-build
	@echo "[netlist] negative control: upset two copies of the frame length code of a running frame"
	@$(call upset_run,upset-double-frame-info,+upset_copies=2 +upset_site=stream_frame_info)

# The longest runs go first, so that two run side by side to the end. The
# control of the latency in force is the second longest (about 5,800 BCs),
# because its drain waits out the scoreboard watchdog on the extra frame event.
netlist-upset:
	@$(NETLIST_MAKE) netlist-upset-build
	@$(NETLIST_MAKE) -k -j 2 -o netlist-upset-build \
	  netlist-upset-single netlist-upset-double-stream-latency netlist-upset-stream \
	  netlist-upset-double-start netlist-upset-double-timestamp netlist-upset-double-queue \
	  netlist-upset-double-bcid netlist-upset-double-tag netlist-upset-double-latency \
	  netlist-upset-double-frame-info

# The same test on the RTL, as a reference for the netlist runs
netlist-upset-rtl:
	@rm -rf $(NETLIST_DIR)/rtl_upset && mkdir -p $(NETLIST_DIR)/rtl_upset
	@echo "[netlist] building the upset test on the RTL"
	@$(call netlist_result,rtl-upset-build,$(POPPY) verilate --cc --exe --build --assert -j $(BUILD_JOBS) \
	  --timescale 1ns/1ps -f dv/top/jr_top_upset.f --top-module jr_top -Mdir $(NETLIST_DIR)/rtl_upset/obj -o sim \
	  > $(NETLIST_DIR)/rtl_upset/build.log 2>&1)
	@$(call netlist_result,rtl-upset,$(NETLIST_DIR)/rtl_upset/obj/sim +seed=$(NETLIST_SEED) \
	  > $(NETLIST_DIR)/rtl_upset/run.log 2>&1; code=$$?; tail -1 $(NETLIST_DIR)/rtl_upset/run.log; [ $$code -eq 0 ])

# ------------------------------------------------------------------------------
# Every gate-level test, then one table

netlist-test:
	@mkdir -p $(NETLIST_DIR) && rm -f $(RESULTS)
	@echo "[netlist] gate-level tests, seed $(NETLIST_SEED), periphery netlists from $(NETLIST_STAGE)"
	@$(NETLIST_MAKE) -k netlist-reset netlist-flow netlist-upset || true
	@$(NETLIST_MAKE) netlist-table

netlist-table:
	@echo; printf '%-34s %-6s %8s\n' step result seconds; \
	awk '{ printf "%-34s %-6s %8s\n", $$1, $$2, $$3 }' $(RESULTS); \
	passed=$$(awk '$$1 !~ /build$$/ && $$2 == "pass"' $(RESULTS) | wc -l); \
	failed=$$(awk '$$1 !~ /build$$/ && $$2 != "pass"' $(RESULTS) | wc -l); \
	for step in reset flow $(addprefix flow-,$(NETLIST_TOA_SCENARIOS) $(NETLIST_STREAM_SCENARIOS) $(NETLIST_CLUSTER_SCENARIOS)) upset-single upset-double-latency \
	  upset-double-tag upset-double-bcid upset-double-queue upset-double-start upset-double-timestamp \
	  upset-stream upset-double-stream-latency upset-double-frame-info; do \
	  grep -q "^$$step " $(RESULTS) || { echo "[netlist] $$step did not run"; failed=$$(( failed + 1 )); }; \
	done; \
	echo "netlist: $$passed passed, $$failed failed"; [ $$failed -eq 0 ]
