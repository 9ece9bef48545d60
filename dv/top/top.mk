# Top-level harness: long statistical runs and the receiver self-test
#
# make -f dv/top/top.mk top-efficiency        design point on the 2 x 96 slice
# make -f dv/top/top.mk top-efficiency-table  latency and rate table on the 2 x 96 slice
# make -f dv/top/top.mk top-suite SUITE=flow  one CI suite (flow, commands, corners, stress)
# make -f dv/top/top.mk top-selftest          lane receiver against a reference transmitter
#
# SIM=verilator or the team simulator (the default, see tools/). The 2 x 96
# slice needs more memory than 24 GiB to build with Verilator.

BUILD_DIR ?= build
BUILD_JOBS ?= 2
VERILATOR ?= verilator
CXX ?= g++
SEED ?= 1
SUITE ?= flow
TOP_DIR := $(BUILD_DIR)/top

-include tools/tools.mk
SIM ?= $(TEAM_SIM)
verilator_build_cpp ?= $(VERILATOR) --assert --timescale 1ns/1ps -Wno-fatal -j $(BUILD_JOBS) \
  --cc --exe --build -f $(1) --top-module $(2) -Mdir $(3)/obj -o sim
verilator_run_cpp ?= $(3)/obj/sim +verilator+seed+$(4) +verilator+rand+reset+2 +seed=$(4)

TOP_BUILD = mkdir -p $(TOP_DIR)/$(SIM)/$(1) && \
  $(call $(SIM)_build_cpp,dv/top/$(1).f,jr_top,$(TOP_DIR)/$(SIM)/$(1)) > $(TOP_DIR)/$(SIM)/$(1)/build.log 2>&1
TOP_RUN = $(call $(SIM)_run_cpp,dv/top/$(1).f,jr_top,$(TOP_DIR)/$(SIM)/$(1),$(SEED))

.PHONY: top-efficiency top-efficiency-table top-suite top-selftest

top-efficiency:
	$(call TOP_BUILD,jr_top_efficiency)
	$(call TOP_RUN,jr_top_efficiency) 2>&1 | tee $(TOP_DIR)/$(SIM)/jr_top_efficiency/run-$(SEED).log

top-efficiency-table:
	$(call TOP_BUILD,jr_top_efficiency_table)
	$(call TOP_RUN,jr_top_efficiency_table) 2>&1 | tee $(TOP_DIR)/$(SIM)/jr_top_efficiency_table/run-$(SEED).log

top-suite:
	$(call TOP_BUILD,jr_top_ci)
	$(call TOP_RUN,jr_top_ci) +suite=$(SUITE) 2>&1 | tee $(TOP_DIR)/$(SIM)/jr_top_ci/run-$(SUITE)-$(SEED).log

top-selftest:
	@mkdir -p $(TOP_DIR)/selftest
	$(CXX) -std=c++17 -O2 -Wall -Wextra -DJR_RECEIVER_SELFTEST_MAIN -o $(TOP_DIR)/selftest/receiver_selftest \
	  dv/top/receiver_selftest.cpp dv/top/lane_receiver.cpp
	$(TOP_DIR)/selftest/receiver_selftest
