# Formal proofs
#
# Included by the Makefile, or run alone with make -f dv/formal/formal.mk formal.
# A job is folder/job file:task under dv/formal; its work folder goes to $(BUILD_DIR)/formal.

BUILD_DIR ?= build
SBY ?= sby
FORMAL_DIR := $(abspath $(BUILD_DIR))/formal
FORMAL_PARALLEL ?= $(or $(JOBS),$(shell nproc 2>/dev/null || echo 2))
FORMAL_TIMEOUT ?= 600

# Under make ci the jobs take their slots from those of make ci
FORMAL_MAKE_JOBS = $(if $(CI_SHARED_JOBS),,-j $(FORMAL_PARALLEL))

# Start the long jobs first, so that the short ones fill in behind them
FORMAL_JOBS := \
  pix_region/pix_region:cover \
  pix_region/pix_region:prove \
  pix_region/pix_region:order \
  trig/trig:queue \
  core_col/core_col:bounds \
  core_col/core_col:stream_bounds \
  core_col/core_col:toa_bounds \
  trig/trig:bmc \
  trig/trig:owner \
  trig/trig:frame \
  trig/trig:frame_timeout \
  core_col/core_col:safety \
  core_col/core_col:stream_safety \
  core_col/core_col:toa_safety \
  core_col/core_col:cover \
  enc_cluster/enc_cluster:runs \
  enc_cluster/enc_cluster:hits \
  enc_cluster/enc_cluster:cover \
  trig/trig:table

formal_name = $(subst /,_,$(subst :,_,$(1)))
FORMAL_RESULTS := $(foreach j,$(FORMAL_JOBS),$(FORMAL_DIR)/$(call formal_name,$(j)).result)

.PHONY: formal formal-results

formal:
	@echo "[formal] $(words $(FORMAL_JOBS)) jobs, $(if $(CI_SHARED_JOBS),in the job slots of make ci,$(FORMAL_PARALLEL) at a time)," \
	  "each stopped after $(FORMAL_TIMEOUT) s"
	@mkdir -p $(FORMAL_DIR); rm -f $(FORMAL_RESULTS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -k $(FORMAL_MAKE_JOBS) \
	  formal-results || true
	@passed=0; failed=0; \
	for job in $(FORMAL_JOBS); do \
	  name=$$(echo $$job | tr '/:' '__'); \
	  result=$$(cat $(FORMAL_DIR)/$$name.result 2>/dev/null || echo missing); \
	  if [ "$$result" = pass ]; then \
	    passed=$$((passed + 1)); \
	  else \
	    failed=$$((failed + 1)); \
	    echo "[formal] FAILED: $$job ($$result), log in $(FORMAL_DIR)/$$name.log"; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed" | tee $(FORMAL_DIR)/summary.txt; \
	[ $$failed -eq 0 ]

formal-results: $(FORMAL_RESULTS)

# Run a job from its own folder, where the paths of its files section hold. Only a
# passed proof counts; a failed, undecided or timed-out one is a failure. SymbiYosys
# is kept off the make job server, because it would hold the tokens of other jobs.
define formal_run
job=$(1); folder=dv/formal/$$(dirname $${job%%:*}); \
file=$$(basename $${job%%:*}).sby; task=$${job##*:}; \
log=$(FORMAL_DIR)/$(2).log; start=$$(date +%s); code=0; \
echo "[formal] $$job: started"; \
(cd $$folder && MAKEFLAGS= MFLAGS= timeout --kill-after=10 $(FORMAL_TIMEOUT) \
  $(SBY) -f -d $(FORMAL_DIR)/$(2) $$file $$task) > $$log 2>&1 || code=$$?; \
if [ $$code -eq 0 ] && grep -q 'DONE (PASS' $$log; then result=pass; \
elif [ $$code -eq 124 ] || [ $$code -eq 137 ] || grep -q 'DONE (TIMEOUT' $$log; then \
  result=timeout; \
elif grep -q 'DONE (FAIL' $$log; then result=fail; \
else result=undecided; fi; \
echo $$result > $(FORMAL_DIR)/$(2).result; \
printf '[formal] %-32s %-9s %5ss  %s\n' "$$job" "$$result" "$$(( $$(date +%s) - start ))" \
  "$$(grep -o 'summary: .*' $$log | grep 'returned\|successful\|failed\|reached' | tail -1 \
    | cut -c10-)"
endef

$(FORMAL_DIR)/%.result: FORCE
	@$(call formal_run,$(strip $(foreach j,$(FORMAL_JOBS),$(if \
	  $(filter $*,$(call formal_name,$(j))),$(j)))),$*)

FORCE:
