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

# Synthesis at the slow corner with RVT cells
FLOW_HOME ?= /opt/orfs/flow
SYNTH_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIBS := $(addprefix $(SYNTH_LIB_DIR)/,asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_THREADS ?= $(JOBS)
# $(call synth_run,TOP,FILE LIST,SDC,OUT,KEPT MODULES[,STAGES]): netlist and reports in OUT, log on standard output
synth_run = $(SYNTH) tools/synth.tcl top=$(1) files=$(2) sdc=$(3) out=$(4) threads=$(SYNTH_THREADS) \
  "libs=$(SYNTH_LIBS)" "dont_use=$(SYNTH_DONT_USE)" "keep=$(5)" $(if $(6),stages=$(6))
# $(call synth_log_figures,LOG,OUT): cells, area, slack and latest path of the log, one figure a line
synth_log_figures = $(PYTHON) tools/synth_log.py $(1) $(2)

# Router, in place of openroad under the stock flow
# We copy the synthesized netlist and constraints in as the flow's synthesis results and tell make they are
# old (-o), because the flow would otherwise run its own synthesis. Results, reports and logs go under WORK.
PNR := laypnr
PNR_EXE ?= $(shell command -v $(PNR))
PNR_TARGET ?= finish
# $(call pnr_run,CONFIG,NETLIST,SDC,WORK,CORES): log on standard output
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath $(1)) \
  OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(abspath $(2)) NUM_CORES=$(5) WORK_HOME=$(abspath $(4)) \
  RESULTS_DIR=$(abspath $(4))/results REPORTS_DIR=$(abspath $(4))/reports LOG_DIR=$(abspath $(4))/logs \
  OBJECTS_DIR=$(abspath $(4))/objects -o $(abspath $(4))/results/1_2_yosys.v \
  -o $(abspath $(4))/results/1_2_yosys.sdc
pnr_run = mkdir -p $(4)/results $(4)/reports $(4)/logs $(4)/objects && cp $(2) $(4)/results/1_2_yosys.v && \
  cp $(3) $(4)/results/1_2_yosys.sdc && $(call pnr_flow,$(1),$(2),$(3),$(4),$(5)) $(PNR_TARGET)

# Equivalence checker
EQUIV := eqcheck

# Commands that must be installed
TOOL_COMMANDS := $(SIM) $(SYNTH)

# Gate-level simulation with the RVT cell models, timing off
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS = $(wildcard $(GLS_CELL_DIR)/*RVT*.v) $(GLS_CELL_DIR)/empty.v
# $(call gls_batch,OUT,LIST,FILE LIST OPTIONS,TOP): as sim_batch, with the cell models as a library
gls_batch = $(call sim_batch,$(1),$(2),-nospecify $(addprefix -v ,$(GLS_CELL_MODELS)) $(3),$(4))

# Equivalence by equiv.sh, against a reference that synthesis writes from the RTL
EQUIV_CLOCKS ?= clk_i
EQUIV_WALL_S ?= 3600
EQUIV_THREADS ?= $(JOBS)
# An x of the reference must match every value (free), or may stand for any value (dont_care)
EQUIV_GOLDEN_X ?= free
# $(call equiv_run,DIR,TOP,FILE LIST,NETLIST,STAGES): exit 0 only for a proof
equiv_run = env EQUIV_LIBS="$(SYNTH_LIBS)" EQUIV_CLOCKS="$(EQUIV_CLOCKS)" EQUIV_WALL_S=$(EQUIV_WALL_S) \
  EQUIV_THREADS=$(EQUIV_THREADS) EQUIV_GOLDEN_X=$(EQUIV_GOLDEN_X) tools/equiv.sh $(1) $(2) $(3) $(4) $(5)
