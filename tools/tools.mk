# Team tool commands, included by the Makefile

# Simulator
SIM := poppy
SIM_DEFINES ?=
SIM_FLAGS := --timescale 1ns/1ps $(SIM_DEFINES)
# $(call sim_build_check,FILE LIST OPTIONS,TOP): compiles without running
sim_build_check = $(SIM) sim --lint-only $(SIM_FLAGS) $(1) --top $(2)
# $(call sim_batch,OUT,LIST,FILE LIST OPTIONS,TOP): one build, one run per LIST row
sim_batch = SIM_JOBS=$(JOBS) SIM_TIMEOUT=$(CASE_TIMEOUT) tools/sim_batch.sh $(1) $(2) $(SIM_FLAGS) $(3) --top $(4)

# Synthesis, lint with the chip rules
SYNTH := gatesyn
# $(call elab_check,TOP,FILE LIST)
elab_check = $(SYNTH) lint --top $(1) --rules chip --no-latches -F $(2)

# Router and equivalence checker
PNR := laypnr
EQUIV := eqcheck

# Commands that must be installed
TOOL_COMMANDS := $(SIM) $(SYNTH)
