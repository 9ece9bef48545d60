# Synthesis, layout and equivalence with the team tools

SHELL := /bin/bash
BUILD_DIR ?= build
RTL_LIST ?= rtl/jr_rtl.f
GATESYN ?= gatesyn
LAYPNR ?= laypnr
EQCHECK ?= eqcheck
FLOW_HOME ?= /opt/orfs/flow

SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_THREADS ?= 2
SYNTH_JOBS ?= 2
PNR_JOBS ?= 2
PNR_STOP ?= finish

.PHONY: synth synth-table pnr pnr-table equiv

# ------------------------------------------------------------------------------
# Libraries

ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
ASAP7_LIB_DIR := $(ASAP7_DIR)/lib/NLDM
ASAP7_SLOW_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,SEQ_RVT_SS_nldm_220123.lib \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)
# The block queue RAM of jr_out maps to this register file under JR_SYNTH_ASAP7
QUEUE_RAM_LIB := $(ASAP7_LIB_DIR)/fakeregfile_128x64.lib

# ------------------------------------------------------------------------------
# Synthesis runs

CHIP_COLS := 50
CHIP_ROWS := 96
PERIPH_UNITS := jr_bx_timer jr_cmd jr_trig jr_cfg jr_cal jr_evb jr_enc jr_out jr_mon
SYNTH_RUNS := $(PERIPH_UNITS) region col8 col16 slice col96 chip
TMR_RUNS := jr_bx_timer jr_cmd jr_trig jr_cfg jr_cal slice chip

$(foreach unit,$(PERIPH_UNITS),$(eval $(unit).top := $(unit))$(eval $(unit).sdc := syn/jr_periph.sdc))
jr_cfg.params := NUM_CORE_COLS=$(CHIP_COLS)
jr_evb.params := NUM_CORE_COLS=$(CHIP_COLS)
jr_mon.params := NUM_CORE_COLS=$(CHIP_COLS)
jr_out.macros := $(QUEUE_RAM_LIB)
# The encoder names its clock clk_i, and equivalence must name the same port
jr_enc.clocks := clk_i

region.top := jr_pix_region
region.sdc := syn/jr_matrix.sdc

$(foreach rows,8 16 96,$(eval col$(rows).top := jr_core_col)$(eval col$(rows).sdc := syn/jr_matrix.sdc) \
  $(eval col$(rows).params := NUM_REGION_ROWS=$(rows))$(eval col$(rows).uses := region))

slice.top := jr_top
slice.sdc := syn/jr_top.sdc
slice.params := NUM_CORE_COLS=2 NUM_REGION_ROWS=8
slice.macros := $(QUEUE_RAM_LIB)

# The pixel pins of the full chip go straight to the bumps, without port buffers
chip.top := jr_top
chip.sdc := syn/jr_top.sdc
chip.params := NUM_CORE_COLS=$(CHIP_COLS) NUM_REGION_ROWS=$(CHIP_ROWS)
chip.macros := $(QUEUE_RAM_LIB)
chip.uses := col96
chip.options := port_buffers=0

abstract_of = $(if $($(1).uses),$(SYNTH_DIR)/$($(1).uses)/abstract.lib)

# Synthesize one run into its folder, and check its triplicated registers
# $(call synth_run,run,folder)
define synth_run
	@mkdir -p $(2)
	@rm -f $(2)/summary.txt $(2)/tmr.log
	@echo "[synth] $(1): $($(1).top) $($(1).params)"
	@start=$$(date +%s); set +e; \
	TMPDIR=/tmp $(GATESYN) tools/synth.tcl top=$($(1).top) out=$(2) sdc=$($(1).sdc) \
	  list=$(RTL_LIST) "libs=$(ASAP7_SLOW_LIBS)" "params=$($(1).params)" \
	  "macro_libs=$($(1).macros) $(call abstract_of,$(1))" "blackboxes=$($(1).boxes)" \
	  threads=$(SYNTH_THREADS) $($(1).options) $(3) 2>&1 \
	  | tee $(2)/synth.log | grep --line-buffered -E '^\[synth\]|ERROR|FLOW-04[02]'; \
	code=$${PIPESTATUS[0]}; set -e; \
	echo "seconds $$(( $$(date +%s) - start ))" >> $(2)/summary.txt; \
	[ $$code -eq 0 ] || { echo "[synth] $(1): FAILED, see $(2)/synth.log"; exit 1; }
	@bits=$$(awk '$$1 == "tmr_bits" { print $$2 }' $(2)/summary.txt); \
	if [ "$$bits" != 0 ] || [ -n "$(filter $(1),$(TMR_RUNS))" ]; then \
	  CHECK_LIBS="$(ASAP7_SLOW_LIBS) $($(1).macros) $(call abstract_of,$(1))" \
	  CHECK_NETLIST=$(2)/net.v CHECK_TOP=$($(1).top) CHECK_EXPECTED=$(2)/tmr_expected.txt \
	  $(LAYPNR) -exit syn/check_tmr.tcl > $(2)/tmr.log 2>&1 && result=pass || result=fail; \
	  { grep '^\[tmr\]' $(2)/tmr.log || true; }; echo "tmr $$result" >> $(2)/summary.txt; \
	  [ $$result = pass ]; \
	else \
	  echo "tmr none" >> $(2)/summary.txt; \
	fi
endef

$(foreach run,$(SYNTH_RUNS),$(eval .PHONY: synth-$(run)))
$(foreach run,$(SYNTH_RUNS),$(eval synth-$(run): $(if $($(run).uses),abstract-$($(run).uses))))
$(foreach run,$(SYNTH_RUNS),$(eval synth-$(run): ; $$(call synth_run,$(run),$(SYNTH_DIR)/$(run))))

# Timing abstract of a block; made again only when its netlist or constraints change
abstract-region: synth-region
abstract-col96: synth-col96
abstract-%:
	@dir=$(SYNTH_DIR)/$*; \
	sum=$$(cat $$dir/net.v $($*.sdc) $(call abstract_of,$*) | sha256sum | cut -c1-16); \
	if [ -f $$dir/abstract.lib ] && [ "$$(cat $$dir/abstract.sum 2>/dev/null)" = "$$sum" ]; then \
	  echo "[abstract] $*: netlist unchanged, abstract kept"; \
	else \
	  echo "[abstract] $*: writing the timing abstract of $($*.top)"; start=$$(date +%s); \
	  rm -f $$dir/abstract.lib $$dir/abstract.sum; \
	  ABSTRACT_LIBS="$(ASAP7_SLOW_LIBS) $(call abstract_of,$*)" ABSTRACT_NETLIST=$$dir/net.v \
	  ABSTRACT_TOP=$($*.top) ABSTRACT_SDC=$($*.sdc) ABSTRACT_OUT=$$dir/abstract.lib \
	  $(LAYPNR) -exit syn/write_abstract.tcl > $$dir/abstract.log 2>&1 \
	    || { echo "[abstract] $*: FAILED, see $$dir/abstract.log"; exit 1; }; \
	  echo $$sum > $$dir/abstract.sum; \
	  echo "[abstract] $*: done in $$(( $$(date +%s) - start )) s"; \
	fi

# Every run, then one table; any failed run, negative slack or lost copy fails the target
synth:
	@mkdir -p $(SYNTH_DIR)
	@echo "[synth] $(words $(SYNTH_RUNS)) runs at the ASAP7 slow corner, $(SYNTH_JOBS) at a time"
	@$(MAKE) --no-print-directory -k -j $(SYNTH_JOBS) -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix synth-,$(SYNTH_RUNS)) || true
	@$(call synth_table,$(SYNTH_RUNS))

# The table alone, from the results in place
synth-table:
	@$(call synth_table,$(SYNTH_RUNS))

# Figures that every run must give; the runs that hold clk_bx registers also give their slack
SYNTH_KEYS := cells registers area slack_clk_480 slack_ports tmr seconds
SYNTH_BX_RUNS := jr_bx_timer region col8 col16 slice col96 chip
synth_keys = $(SYNTH_KEYS) $(if $(filter $(1),$(SYNTH_BX_RUNS)),slack_clk_bx)

# One line of the table: $(call synth_row,run)
synth_row = row $(1) $($(1).top) "$(or $($(1).params),-)" "$(call synth_keys,$(1))" \
  $(if $(filter $(1),$(TMR_RUNS)),pass,pass none);

# A missing summary, key or figure fails the table, and so does a slack that is no number
# $(call synth_table,runs)
define synth_table
failed=0; table=$(SYNTH_DIR)/summary.txt; \
format='%-12s %-14s %-32s %9s %9s %11s %8s %8s %8s %-5s %6s\n'; \
value() { [ -f $(SYNTH_DIR)/$$1/summary.txt ] || { echo -; return; }; \
  awk -v key=$$2 '$$1 == key { found = $$2 } END { print (found == "" ? "-" : found) }' \
  $(SYNTH_DIR)/$$1/summary.txt; }; \
row() { \
  local run=$$1 top=$$2 parameters=$$3 keys=$$4 key figure; shift 4; local copies="$$*"; \
  local -A shown=(); \
  if [ ! -f $(SYNTH_DIR)/$$run/summary.txt ]; then \
    echo "[synth] FAILED: $$run has no summary"; failed=1; fi; \
  for key in $$keys; do \
    figure=$$(value $$run $$key); \
    case $$key:$$figure in \
      *:-) echo "[synth] FAILED: $$run gives no $$key"; failed=1; figure=missing;; \
      tmr:*) [[ " $$copies " == *" $$figure "* ]] \
        || { echo "[synth] FAILED: $$run copy check gives '$$figure', not $${copies// / or }"; failed=1; };; \
      *:none) echo "[synth] FAILED: $$run gives no $$key"; failed=1; figure=missing;; \
      slack_*:-[0-9]*) echo "[synth] FAILED: $$run misses setup, $$key $$figure ps"; failed=1;; \
      slack_*:*) [[ $$figure =~ ^[0-9]+(\.[0-9]+)?$$ ]] \
        || { echo "[synth] FAILED: $$run gives $$key '$$figure', not a slack"; failed=1; };; \
    esac; \
    shown[$$key]=$$figure; \
  done; \
  printf "$$format" $$run $$top "$$parameters" $${shown[cells]:--} $${shown[registers]:--} $${shown[area]:--} \
    $${shown[slack_clk_480]:--} $${shown[slack_clk_bx]:--} $${shown[slack_ports]:--} \
    $${shown[tmr]:--} $${shown[seconds]:--} >> $$table; \
}; \
printf "$$format" run top parameters cells registers area_um2 clk_480 clk_bx ports tmr sec > $$table; \
$(foreach run,$(1),$(call synth_row,$(run))) \
if [ "$$(value chip cells)" != - ] && [ "$$(value col96 cells)" != - ] && [ "$$(value region cells)" != - ]; then \
  regions=$$(( 2 * $(CHIP_ROWS) )); \
  echo "full chip, from the chip top, $(CHIP_COLS) columns and $$(( $(CHIP_COLS) * regions )) regions:" \
    "$$(( $$(value chip cells) - $(CHIP_COLS) + $(CHIP_COLS) * ($$(value col96 cells) - regions + regions * $$(value region cells)) )) cells," \
    "$$(( $$(value chip registers) + $(CHIP_COLS) * ($$(value col96 registers) + regions * $$(value region registers)) )) registers," \
    "$$(value chip area) um2" >> $$table; \
fi; \
echo; cat $$table; \
if [ $$failed -eq 0 ]; then echo "[synth] every run gave every figure, met timing and kept every copy"; \
else echo "[synth] failed, see above"; exit 1; fi
endef

# ------------------------------------------------------------------------------
# Equivalence of synthesized periphery units against their RTL

EQ_UNITS ?= jr_cmd jr_trig jr_evb jr_enc jr_out jr_mon
EQ_DIR := $(SYNTH_DIR)/eq

# Every unit is proved with golden_x: free, in which the netlist must match
# every value of an x of the reference. <unit>.golden_x can set dont_care for a
# unit that reads x past the end of an array, with its reason here; no unit
# does.

# eqcheck refuses inputs in its working folder, so they go one folder below
# $(call eq_job,top,macro libraries,clocks,hints,golden x)
define eq_job
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/net.v', 'in/ref.v.boxes']
verilog_design1_top: '$(1)'
verilog_design2_top: '$(1)'
liberty_files: [$(call quoted_list,$(ASAP7_SLOW_LIBS) $(2))]
mode: replace
golden_x: $(or $(5),free)
coarse_cells: true
clock: [$(call quoted_list,$(3))]
$(if $(word 2,$(3)),control_rule: off)
$(if $(4),hints: ['$(4)'])
budget_wall_s: 1800
report_json: report.json
log_file: check.log
endef

comma := ,
empty :=
space := $(empty) $(empty)
quoted_list = $(subst $(space),$(comma)$(space),$(strip $(foreach word,$(1),'$(word)')))

# $(call eq_reference,top,parameters,black boxes,macro libraries,folder)
eq_reference = $(GATESYN) ref --top $(1) -D JR_SYNTH_ASAP7 $(addprefix -G ,$(2)) \
  $(addprefix --lib ,$(ASAP7_SLOW_LIBS) $(4)) $(addprefix --blackbox ,$(3)) \
  $(if $(3),--boxes-by-parameters) --findings $(5)/ref.findings -o $(5)/ref.v -f $(RTL_LIST)

$(foreach unit,$(EQ_UNITS),$(eval .PHONY: equiv-synth-$(unit)))
$(foreach unit,$(EQ_UNITS),$(eval equiv-synth-$(unit): ; \
  $$(call synth_run,$(unit),$(EQ_DIR)/$(unit)/in,stages=$(abspath $(EQ_DIR)/$(unit)/in/stages))))

equiv-%: equiv-synth-%
	@dir=$(EQ_DIR)/$*; rm -f $$dir/result.txt; \
	echo "[equiv] $*: writing the reference"; \
	$(call eq_reference,$*,$($*.params),$($*.boxes),$($*.macros),$$dir/in) > $$dir/ref.log 2>&1 \
	  || { echo "[equiv] $*: FAILED to write the reference, see $$dir/ref.log"; exit 1; }
	@$(file > $(EQ_DIR)/$*/job.yaml,$(call eq_job,$*,$($*.macros),$(or $($*.clocks),clk_480_i),in/stages,$($*.golden_x)))
	@dir=$(EQ_DIR)/$*; start=$$(date +%s); \
	echo "[equiv] $*: proving the netlist against the reference"; \
	set +e; (cd $$(realpath $$dir) && $(EQCHECK) --config job.yaml > run.log 2>&1); code=$$?; set -e; \
	tail -3 $$dir/run.log; \
	echo "[equiv] $*: exit $$code in $$(( $$(date +%s) - start )) s"; \
	echo "$$code $$(( $$(date +%s) - start ))" > $$dir/result.txt; \
	[ $$code -eq 0 ]

equiv:
	@$(MAKE) --no-print-directory -k -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix equiv-,$(EQ_UNITS)) || true
	@failed=0; for unit in $(EQ_UNITS); do \
	  code=$$(cut -d' ' -f1 $(EQ_DIR)/$$unit/result.txt 2>/dev/null || echo none); \
	  if [ "$$code" = 0 ]; then echo "[equiv] $$unit: equivalent"; \
	  else echo "[equiv] FAILED: $$unit (exit $$code)"; failed=1; fi; \
	done; [ $$failed -eq 0 ]

# ------------------------------------------------------------------------------
# Layout of the slice, unit by unit: laypnr under OpenROAD-flow-scripts, from
# netlists synthesized at the slice size

PNR_BLOCKS ?= jr_pix_region jr_core_col jr_bx_timer jr_cmd jr_trig jr_cfg jr_cal jr_evb jr_enc jr_out jr_mon
PNR_DIR := $(SYNTH_DIR)/pnr
PNR_TMR_BLOCKS := jr_bx_timer jr_cmd jr_trig jr_cfg jr_cal jr_top

$(foreach unit,$(PERIPH_UNITS),$(eval pnr-$(unit).top := $(unit))$(eval pnr-$(unit).sdc := syn/jr_periph.sdc) \
  $(eval pnr-$(unit).boxes := $($(unit).boxes))$(eval pnr-$(unit).macros := $($(unit).macros)) \
  $(eval pnr-$(unit).golden_x := $($(unit).golden_x))$(eval pnr-$(unit).clocks := $($(unit).clocks)))
pnr-jr_cfg.params := NUM_CORE_COLS=2
pnr-jr_evb.params := NUM_CORE_COLS=2
pnr-jr_mon.params := NUM_CORE_COLS=2
pnr-jr_pix_region.top := jr_pix_region
pnr-jr_pix_region.sdc := syn/jr_matrix.sdc
pnr-jr_top.top := jr_top
pnr-jr_top.sdc := syn/jr_top.sdc
pnr-jr_top.params := $(slice.params)
pnr-jr_top.boxes := $(slice.boxes)
pnr-jr_top.macros := $(slice.macros)
pnr-jr_top.clocks := clk_480_i clk_bx_i
pnr-jr_pix_region.clocks := clk_480_i clk_bx_i
pnr-jr_bx_timer.clocks := clk_480_i clk_bx_i

# Clear the results of a block before it is built again, so that a failed synthesis never
# leaves the table an earlier result
pnr-clear-%:
	@rm -f $(PNR_DIR)/$*/result.txt $(PNR_DIR)/$*/cross_result.txt $(PNR_DIR)/$*/flow_result.txt

$(foreach block,$(PNR_BLOCKS) jr_top,$(eval .PHONY: pnr-synth-$(block)))
$(foreach block,$(PNR_BLOCKS) jr_top,$(eval pnr-synth-$(block): pnr-clear-$(block)))
$(foreach block,$(PNR_BLOCKS) jr_top,$(eval pnr-synth-$(block): ; \
  $$(call synth_run,pnr-$(block),$(PNR_DIR)/$(block)/synth)))

# ------------------------------------------------------------------------------
# Core column at the slice size, on macros of the jr_pix_region layout

REGION_LAYOUT := $(abspath $(PNR_DIR))/jr_pix_region/flow/results/asap7/jigsaw_roc/jr_pix_region
REGION_ABSTRACT_FILES := $(addprefix $(REGION_LAYOUT)/jr_pix_region,.lef _WC.lib _BC.lib)

pnr-jr_core_col.top := jr_core_col
pnr-jr_core_col.sdc := syn/jr_matrix.sdc
pnr-jr_core_col.params := NUM_REGION_ROWS=8
pnr-jr_core_col.macros := $(REGION_LAYOUT)/jr_pix_region_WC.lib
pnr-jr_core_col.clocks := clk_480_i clk_bx_i
pnr-jr_core_col.flow_vars := PNR_MACRO_LEFS=$(REGION_LAYOUT)/jr_pix_region.lef \
  PNR_MACRO_GDS=$(REGION_LAYOUT)/6_final.gds PNR_MACRO_WC_LIBS=$(REGION_LAYOUT)/jr_pix_region_WC.lib \
  PNR_MACRO_BC_LIBS=$(REGION_LAYOUT)/jr_pix_region_BC.lib

# The column reuses the region layout in place, and lays out the region first only when
# the same call asks for it or none has finished
.PHONY: pnr-abstract-jr_pix_region
pnr-synth-jr_core_col: pnr-abstract-jr_pix_region
pnr-abstract-jr_pix_region: $(if $(filter pnr-jr_pix_region pnr-flow-jr_pix_region,$(MAKECMDGOALS)),pnr-flow-jr_pix_region)
	@dir=$(abspath $(PNR_DIR))/jr_pix_region; \
	if [ "$$(awk '$$1 == "flow" { print $$2 }' $$dir/flow_result.txt 2>/dev/null)" != 0 ]; then \
	  echo "[pnr] jr_pix_region: no finished layout, laying it out for the column"; \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-flow-jr_pix_region; \
	  [ "$$(awk '$$1 == "flow" { print $$2 }' $$dir/flow_result.txt)" = 0 ] \
	    || { echo "[pnr] jr_pix_region: FAILED, no layout for the column"; exit 1; }; \
	fi; \
	fresh=1; for file in $(REGION_ABSTRACT_FILES); do \
	  [ $$file -nt $(REGION_LAYOUT)/6_final.odb ] || fresh=0; done; \
	if [ $$fresh = 1 ]; then echo "[pnr] jr_pix_region: layout unchanged, macro views kept"; exit 0; fi; \
	echo "[pnr] jr_pix_region: writing the LEF and Liberty views of the layout"; start=$$(date +%s); \
	MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$$dir/flow \
	  PNR_BLOCK=jr_pix_region PNR_NETLIST=$$dir/synth/net.v PNR_SDC=$(abspath $(pnr-jr_pix_region.sdc)) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(SYNTH_THREADS) do-generate_abstract \
	  > $$dir/abstract.log 2>&1 || { echo "[pnr] jr_pix_region: FAILED, see $$dir/abstract.log"; exit 1; }; \
	for file in $(REGION_ABSTRACT_FILES); do [ -f $$file ] \
	  || { echo "[pnr] jr_pix_region: FAILED, $$file missing"; exit 1; }; done; \
	echo "[pnr] jr_pix_region: macro views written in $$(( $$(date +%s) - start )) s"

# Place and route one block to $(PNR_STOP)
pnr-flow-%: pnr-synth-%
	@dir=$(abspath $(PNR_DIR))/$*; start=$$(date +%s); \
	rm -f $$dir/flow_result.txt $$dir/flow/reports/asap7/jigsaw_roc/$*/corner_slack.txt; \
	echo "[pnr] $*: layout to $(PNR_STOP) in $$dir/flow"; \
	set +e; MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$$dir/flow \
	  PNR_BLOCK=$* PNR_NETLIST=$$dir/synth/net.v PNR_SDC=$(abspath $(pnr-$*.sdc)) \
	  OPENROAD_EXE=$$(command -v $(LAYPNR)) NUM_CORES=$(SYNTH_THREADS) $(pnr-$*.flow_vars) $(PNR_STOP) \
	  > $$dir/flow.log 2>&1; code=$$?; set -e; \
	seconds=$$(( $$(date +%s) - start )); \
	echo "[pnr] $*: flow exit $$code after $$seconds s, log $$dir/flow.log"; \
	printf 'seconds %s\nflow %s\n' $$seconds $$code > $$dir/flow_result.txt

# Check a laid-out block: routing faults, slack, copies and equivalence of the routed netlist
# $(call pnr_check,block)
define pnr_check
	@$(file > $(PNR_DIR)/$(1)/eq.yaml,$(call eq_job,$(pnr-$(1).top),$(pnr-$(1).macros),$(or $(pnr-$(1).clocks),clk_480_i),,$(pnr-$(1).golden_x)))
	@dir=$(abspath $(PNR_DIR))/$(1); \
	reports=$$dir/flow/reports/asap7/jigsaw_roc/$(1); results=$$dir/flow/results/asap7/jigsaw_roc/$(1); \
	cp $$dir/flow_result.txt $$dir/result.txt; \
	if [ -f $$reports/5_route_drc.rpt ]; then \
	  echo "drc $$(grep -c 'violation type' $$reports/5_route_drc.rpt)" >> $$dir/result.txt; fi; \
	if [ -f $$dir/flow/logs/asap7/jigsaw_roc/$(1)/6_report.log ]; then \
	  awk '/^  Fill cell|^  Tap cell/ { skip += $$3 } /^  Total/ { total = $$2 } \
	    /^  Sequential cell/ { print "flops", $$3 } /^Design area/ { print "area", $$3 } \
	    END { if (total) print "cells", total - skip }' \
	    $$dir/flow/logs/asap7/jigsaw_roc/$(1)/6_report.log >> $$dir/result.txt; fi; \
	if [ -f $$reports/corner_slack.txt ]; then \
	  awk '{ print "slack_" $$1 "_" $$2 "_" $$3, $$4 }' $$reports/corner_slack.txt >> $$dir/result.txt; fi; \
	if [ -n "$(filter $(1),$(PNR_TMR_BLOCKS))" ] && [ -f $$results/6_final.v ]; then \
	  CHECK_LIBS="$(ASAP7_SLOW_LIBS) $(pnr-$(1).macros)" CHECK_NETLIST=$$results/6_final.v \
	  CHECK_TOP=$(1) CHECK_EXPECTED=$$dir/synth/tmr_expected.txt \
	  $(LAYPNR) -exit syn/check_tmr.tcl > $$dir/tmr.log 2>&1 && tmr=pass || tmr=fail; \
	  { grep '^\[tmr\]' $$dir/tmr.log || true; }; echo "tmr $$tmr" >> $$dir/result.txt; fi; \
	if [ -f $$results/6_final.v ]; then \
	  echo "[pnr] $(1): proving the routed netlist against the RTL"; \
	  rm -rf $$dir/eq; mkdir -p $$dir/eq/in; cp $$results/6_final.v $$dir/eq/in/net.v; \
	  cp $$dir/eq.yaml $$dir/eq/job.yaml; \
	  set +e; \
	  $(call eq_reference,$(pnr-$(1).top),$(pnr-$(1).params),$(pnr-$(1).boxes),$(pnr-$(1).macros),$$dir/eq/in) \
	    > $$dir/eq/ref.log 2>&1 && ( cd $$dir/eq && $(EQCHECK) --config job.yaml > run.log 2>&1 ); \
	  eq=$$?; set -e; echo "eq $$eq" >> $$dir/result.txt; fi; \
	sed 's/^/[pnr] $(1): /' $$dir/result.txt; \
	[ "$$(awk '$$1 == "flow" { print $$2 }' $$dir/result.txt)" = 0 ]
endef

pnr-%: pnr-flow-%
	$(call pnr_check,$*)

pnr-check-%:
	$(call pnr_check,$*)

# ------------------------------------------------------------------------------
# Timing of the assembled slice: the routed netlists and parasitics of every block
# under a netlist of the slice top alone, timed by laypnr with syn/time_slice.tcl

SLICE_BLOCKS := jr_bx_timer jr_cmd jr_cfg jr_cal jr_trig jr_core_col jr_evb jr_out jr_mon
SLICE_DIR := $(abspath $(PNR_DIR))/slice
ASAP7_FAST_LIBS := $(addprefix $(ASAP7_LIB_DIR)/asap7sc7p5t_,SEQ_RVT_FF_nldm_220123.lib \
  AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz OA_RVT_FF_nldm_211120.lib.gz \
  SIMPLE_RVT_FF_nldm_211120.lib.gz)

# The top keeps its own logic, and every unit and column is a black box
pnr-slice_top.top := jr_top
pnr-slice_top.sdc := syn/jr_top.sdc
pnr-slice_top.params := $(slice.params)
pnr-slice_top.boxes := $(SLICE_BLOCKS)
pnr-slice_top.options := port_buffers=0

layout_results = $(abspath $(PNR_DIR))/$(1)/flow/results/asap7/jigsaw_roc/$(1)

.PHONY: pnr-slice pnr-synth-slice_top
pnr-synth-slice_top: pnr-clear-slice
	$(call synth_run,pnr-slice_top,$(SLICE_DIR)/synth)

# gatesyn names a black box with parameters <module>__<hash>, so the top netlist is given the
# module names of the routed blocks before it is linked
pnr-slice: pnr-synth-slice_top
	@dir=$(SLICE_DIR); rm -rf $$dir/reports $$dir/result.txt $$dir/cross_result.txt; \
	mkdir -p $$dir/reports; start=$$(date +%s); \
	for block in $(SLICE_BLOCKS); do \
	  [ "$$(awk '$$1 == "flow" { print $$2 }' $(abspath $(PNR_DIR))/$$block/flow_result.txt 2>/dev/null)" = 0 ] \
	    && [ -f $(call layout_results,$$block)/6_final.v ] && [ -f $(call layout_results,$$block)/6_final.spef ] \
	    || { echo "[pnr] slice: FAILED, no finished layout of $$block"; echo "flow missing_layout" > $$dir/result.txt; \
	         cp $$dir/result.txt $$dir/cross_result.txt; exit 1; }; \
	done; \
	sed -E 's/^(  jr_[a-z0-9_]+)__[0-9a-f]{16} /\1 /' $$dir/synth/net.v > $$dir/top.v; \
	echo "[pnr] slice: timing the routed blocks under the slice top at WC and BC"; \
	set +e; \
	CORNERS="WC BC" REPORTS_DIR=$$dir/reports SLICE_TOP_NETLIST=$$dir/top.v \
	  SLICE_SDC=$(abspath syn/jr_top.sdc) \
	  SLICE_LAYOUTS="$(foreach block,$(SLICE_BLOCKS),$(block) $(call layout_results,$(block)))" \
	  WC_LIB_FILES="$(ASAP7_SLOW_LIBS) $(REGION_LAYOUT)/jr_pix_region_WC.lib $(QUEUE_RAM_LIB)" \
	  BC_LIB_FILES="$(ASAP7_FAST_LIBS) $(REGION_LAYOUT)/jr_pix_region_BC.lib $(QUEUE_RAM_LIB)" \
	  $(LAYPNR) -exit syn/time_slice.tcl > $$dir/time.log 2>&1; code=$$?; set -e; \
	grep '^\[slice\]' $$dir/time.log | sed 's/^\[slice\]/[pnr] slice:/'; \
	[ $$code -eq 0 ] || { echo "[pnr] slice: FAILED, exit $$code, see $$dir/time.log"; tail -3 $$dir/time.log; }; \
	seconds=$$(( $$(date +%s) - start )); \
	for kind in result cross_result; do \
	  printf 'seconds %s\nflow %s\n' $$seconds $$code > $$dir/$$kind.txt; \
	  cat $$dir/reports/cells.txt >> $$dir/$$kind.txt 2>/dev/null || true; \
	done; \
	awk '{ print "slack_" $$1 "_" $$2 "_" $$3, $$4 }' $$dir/reports/corner_slack.txt >> $$dir/result.txt 2>/dev/null || true; \
	awk '{ print "slack_" $$1 "_" $$2 "_" $$3, $$4 }' $$dir/reports/cross/corner_slack.txt >> $$dir/cross_result.txt 2>/dev/null || true; \
	[ $$code -eq 0 ]

pnr:
	@echo "[pnr] $(words $(PNR_BLOCKS)) blocks to $(PNR_STOP), $(PNR_JOBS) at a time, then the slice timing"
	@$(MAKE) --no-print-directory -k -j $(PNR_JOBS) -f $(firstword $(MAKEFILE_LIST)) \
	  $(addprefix pnr-,$(PNR_BLOCKS)) || true
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) pnr-slice || true
	@$(call pnr_table,$(PNR_BLOCKS))

pnr-table:
	@$(call pnr_table,$(PNR_BLOCKS))

# Figures that every layout must give, and the corner and check pairs of its slack
PNR_KEYS := seconds flow drc cells flops area eq
PNR_CORNER_CHECKS := WC_max WC_min BC_max BC_min
pnr_keys = $(PNR_KEYS) $(if $(filter $(1),$(PNR_TMR_BLOCKS)),tmr) $(PNR_CORNER_CHECKS)
# The slice rows time every path, and the paths through a block pin, of the assembled slice
SLICE_KEYS := seconds flow cells $(PNR_CORNER_CHECKS)

# Worst slack of each corner and check over all clocks, with the routing faults and copies. A
# missing result, figure or corner and check pair fails the table, and so does a slack that
# is no number.
# $(call pnr_table,blocks)
define pnr_table
failed=0; table=$(PNR_DIR)/summary.txt; \
format='%-14s %8s %7s %9s %8s %8s %8s %8s %5s %-5s %3s %6s\n'; \
printf "$$format" block cells flops area_um2 WC_setup WC_hold BC_setup BC_hold drc tmr eq sec > $$table; \
value() { [ -f $$1 ] || { echo -; return; }; \
  awk -v key=$$2 '$$1 == key { found = $$2 } END { print (found == "" ? "-" : found) }' $$1; }; \
worst() { [ -f $$1 ] || { echo -; return; }; \
  awk -v prefix=slack_$$2_ 'index($$1, prefix) != 1 { next } \
    $$2 !~ /^-?[0-9]+(\.[0-9]+)?$$/ { bad = $$2; next } \
    found == "" || $$2 + 0 < found + 0 { found = $$2 } \
    END { print (bad != "" ? "unreadable:" bad : found == "" ? "-" : found) }' $$1; }; \
row() { \
  local block=$$1 file=$$2 keys=$$3 key figure; local -A shown=(); \
  [ -f $$file ] || { echo "[pnr] FAILED: $$block has no result"; failed=1; }; \
  for key in $$keys; do \
    case $$key in [WB]C_m??) figure=$$(worst $$file $$key);; *) figure=$$(value $$file $$key);; esac; \
    case $$key:$$figure in \
      *:-) echo "[pnr] FAILED: $$block gives no $$key figure"; failed=1; figure=missing;; \
      *:unreadable:*) echo "[pnr] FAILED: $$block gives $$key slack '$${figure#unreadable:}'"; \
        failed=1; figure=unreadable;; \
      flow:0|drc:0|eq:0|tmr:pass) ;; \
      flow:*) echo "[pnr] FAILED: $$block did not finish (exit $$figure)"; failed=1;; \
      drc:*) echo "[pnr] FAILED: $$block has $$figure routing violations"; failed=1;; \
      eq:*) echo "[pnr] FAILED: routed $$block not proved equal to its RTL (exit $$figure)"; failed=1;; \
      tmr:*) echo "[pnr] FAILED: $$block lost a triplicated copy"; failed=1;; \
      [WB]C_m??:-[0-9]*) echo "[pnr] FAILED: $$block misses $$key by $$figure ps"; failed=1;; \
    esac; \
    shown[$$key]=$$figure; \
  done; \
  printf "$$format" $$block $${shown[cells]:--} $${shown[flops]:--} $${shown[area]:--} \
    $${shown[WC_max]:--} $${shown[WC_min]:--} $${shown[BC_max]:--} $${shown[BC_min]:--} \
    $${shown[drc]:--} $${shown[tmr]:--} $${shown[eq]:--} $${shown[seconds]:--} >> $$table; \
}; \
$(foreach block,$(1),row $(block) $(PNR_DIR)/$(block)/result.txt "$(call pnr_keys,$(block))";) \
row slice $(SLICE_DIR)/result.txt "$(SLICE_KEYS)"; \
row slice_cross $(SLICE_DIR)/cross_result.txt "$(SLICE_KEYS)"; \
echo; cat $$table; \
if [ $$failed -eq 0 ]; then echo "[pnr] every block gave every figure, routed clean and met timing at both corners, and so did the assembled slice"; \
else echo "[pnr] failed, see above"; exit 1; fi
endef
