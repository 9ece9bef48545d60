# Team tool commands
#
# The Makefile includes this file and reaches the team tools only through the
# variables and macros below. See README.rst beside it for versions and steps.

POPPY ?= poppy
GATESYN ?= gatesyn

# Commands that CI checks for before it starts
TEAM_TOOLS := $(POPPY) $(GATESYN)

# Simulator that make test uses unless SIM is given
TEAM_SIM := poppy

# Simulator macros, called as $(call NAME,file list,top,work folder[,seed])
POPPY_FLAGS := --timescale 1ns/1ps

# SV testbench: elaborate alone first, so that a refused source is told apart
# from a failing run (both make the simulator exit with 1)
poppy_build_sv = $(POPPY) elab $(POPPY_FLAGS) -f $(1) --top $(2)
poppy_run_sv = $(POPPY) sim $(POPPY_FLAGS) -f $(1) --top $(2) --seed $(4) \
  --status $(3)/status-$(4).txt --status-ended

# C++ harness, built with the Verilator interface of the simulator
poppy_build_cpp = $(POPPY) verilate --cc --exe --build --assert -j $(BUILD_JOBS) \
  $(POPPY_FLAGS) -f $(1) --top-module $(2) -Mdir $(3)/obj -o sim
poppy_run_cpp = $(3)/obj/sim +seed=$(4)

# Elaboration check: refuse latches, combinational loops, undriven and multiply
# driven nets. The clock gate is a black box, as its model holds the latch.
# Called as $(call ELAB_CMD,top,file list,parameters,extra options)
ELAB_CMD = $(GATESYN) lint --top $(1) --rules chip --no-latches \
  --blackbox jr_clock_gate $(4) -f $(2) $(3)

# The same read with the clock gate model in place of the black box, latches allowed, which shows
# whether a same-edge race warning comes only from the black box
ELAB_GATE_CMD = $(GATESYN) lint --top $(1) --rules chip -f $(2) $(3)

# Compare the warnings of elaboration logs with the expected list; called as
# $(call ELAB_CHECK,logs[,log of the gate model read])
ELAB_CHECK = python3 tools/elab_check.py tools/elab_warnings.txt $(1) \
  $(if $(2),--gate-model $(2))
