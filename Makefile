# Alterf-CPR build and checks

include tools/tools.mk

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci

PYTHON ?= python3
JOBS ?= $(shell nproc)
SEED ?= 1
CASE_TIMEOUT ?= 600
STEP_TIMEOUT ?= 300

BUILD ?= build
RTL_DIR ?= rtl
RESULTS_DIR ?= $(BUILD)/results
CASES ?= $(BUILD)/cases

MAKE_CASES ?= $(PYTHON) dv/model/make_cases.py --out $(CASES)
MAKE_TARGETS ?= $(PYTHON) dv/model/targets.py --out $(CASES)
CHECK_TARGETS ?= $(PYTHON) dv/model/check_targets.py
MODEL_TEST ?= $(PYTHON) -m pytest -q -p no:cacheprovider dv/model/test_model.py
KNOWN_ISSUES ?= dv/known_issues.txt dv/eq/known_issues.txt dv/cd/known_issues.txt
TB_LIST ?= dv/tb/tb.f
TB_TOP ?= tb_cpr_top
CASE_ARG ?= +case_dir=

# Units whose mutants run in CI
MUTANT_UNITS ?= ingress regs freq freq_est modrem wiener unwrap derot monitors

# Shipped builds of the engine, the equalizer and the compensator
BUILD_NAMES := full layout eq_full eq_layout cd_full cd_layout
top_full := cpr_top
list_full := $(RTL_DIR)/cpr.f
top_layout := cpr_top_layout
list_layout := $(RTL_DIR)/cpr_layout.f
top_eq_full := cpr_eq_top
list_eq_full := $(RTL_DIR)/eq/cpr_eq.f
top_eq_layout := cpr_eq_top_layout
list_eq_layout := $(RTL_DIR)/eq/cpr_eq_layout.f
top_cd_full := cpr_cd_top
list_cd_full := $(RTL_DIR)/cd/cpr_cd.f
top_cd_layout := cpr_cd_top_layout
list_cd_layout := $(RTL_DIR)/cd/cpr_cd_layout.f

VERILATOR_WAIVERS := lint/verilator.vlt
SLANG_WAIVERS := lint/slang.f
VERILATOR_TB_FLAGS ?= --binary --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
  -Wno-style

# Unit testbenches
# Each dv/unit/tb_<unit>.sv has top module tb_<unit> and is built with rtl/cpr.f, plus dv/unit/tb_<unit>.f
# if it needs more files. A unit with vectors has a command that writes them into folder $(1) and the
# plusargs that point its testbench to that folder.
UNIT_NAMES := $(patsubst dv/unit/tb_%.sv,%,$(wildcard dv/unit/tb_*.sv))
vectors_cpr_derot = $(PYTHON) dv/unit/derot_vectors.py --out $(1)
args_cpr_derot = +vectors=$(1)
vectors_cpr_freq = $(PYTHON) dv/unit/freq_vectors.py $(1)
args_cpr_freq = +vectors=$(1)
vectors_cpr_freq_est = $(PYTHON) dv/unit/freq_est_vectors.py $(1)
args_cpr_freq_est = +vectors=$(1)
vectors_cpr_modrem = $(PYTHON) dv/unit/modrem_vectors.py --out $(1)
args_cpr_modrem = +vectors=$(1)
vectors_cpr_unwrap = $(PYTHON) dv/unit/unwrap_vectors.py --out $(1)
args_cpr_unwrap = +vectors=$(1)
vectors_cpr_wiener = $(PYTHON) dv/unit/wiener_vectors.py --stim $(1)/stim.txt --expect $(1)/expect.txt
args_cpr_wiener = +stim=$(1)/stim.txt +expect=$(1)/expect.txt
unit_files = -F $(RTL_DIR)/cpr.f $(if $(wildcard dv/unit/tb_$(1).f),-F dv/unit/tb_$(1).f) dv/unit/tb_$(1).sv
# File lists are read with -F, so their paths are relative to the list
top_files := -F $(RTL_DIR)/cpr.f -F $(TB_LIST)

RESULTS := $(PYTHON) scripts/results.py --dir $(RESULTS_DIR)
RECORD := $(RESULTS) run --quiet --timeout $(STEP_TIMEOUT)
TIMED := $(RESULTS) time
JUDGE := $(RESULTS) judge
SUMMARY := $(RESULTS) summary $(addprefix --known ,$(KNOWN_ISSUES))

FORMAT_FILES = $(shell find rtl dv -name "*.sv" -o -name "*.svh" | sort)

.PHONY: ci lint elab test test-verilator mutants synth format-check check-tools clean
.PHONY: lint-steps elab-steps test-steps test-top test-targets test-model test-units cases check-one mutant-steps
.PHONY: ci-steps ci-formal ci-engine ci-eq ci-cd ci-models ci-checks

# Every check leaves build/results/<group>/<name>.status and .log. A failure listed in dv/known_issues.txt
# (a test name and a reason per line) is reported but does not fail the run.
# CI runs its steps in lanes side by side, because most steps keep all cores busy for only part of their
# time: a case writer waits on its longest case, a proof runs on one core and a build ends in a few long
# compiles. Each lane keeps the order its steps need, so every case folder is written once, before the
# simulator, the coverage runs and the mutants read it. Each step's wall and processor time goes to
# build/results/steps.
CI_LANES := ci-formal ci-eq ci-cd ci-engine ci-models ci-checks
# Proofs at a time beside the other lanes
CI_FORMAL_JOBS ?= 3

ci:
	@rm -rf $(RESULTS_DIR)
	-@$(TIMED) ci -- $(MAKE) --no-print-directory -k -j$(words $(CI_LANES)) -Oline ci-steps
	-@$(RESULTS) times --limit 40
	@$(SUMMARY)

ci-steps: $(CI_LANES)

ci-formal:
	-@$(TIMED) formal -- $(MAKE) --no-print-directory -k -j$(CI_FORMAL_JOBS) formal-steps

ci-eq:
	-@$(TIMED) eq_top -- $(MAKE) --no-print-directory -k eq-test-top
	-@$(TIMED) eq_targets -- $(MAKE) --no-print-directory -k eq-test-targets
	-@$(TIMED) eq_coverage -- $(MAKE) --no-print-directory eq-coverage-steps
	-@$(TIMED) eq_mutants -- $(MAKE) --no-print-directory eq-mutant-steps

ci-cd:
	-@$(TIMED) cd_top -- $(MAKE) --no-print-directory -k cd-test-top
	-@$(TIMED) cd_targets -- $(MAKE) --no-print-directory -k cd-test-targets
	-@$(TIMED) cd_coverage -- $(MAKE) --no-print-directory cd-coverage-steps
	-@$(TIMED) cd_mutants -- $(MAKE) --no-print-directory cd-mutant-steps

ci-engine:
	-@$(TIMED) top -- $(MAKE) --no-print-directory -k test-top
	-@$(TIMED) targets -- $(MAKE) --no-print-directory -k test-targets
	-@$(TIMED) coverage -- $(MAKE) --no-print-directory coverage-steps
	-@$(TIMED) mutants -- $(MAKE) --no-print-directory engine-mutant-steps

ci-models:
	-@$(TIMED) eq_model -- $(MAKE) --no-print-directory -k eq-test-model
	-@$(TIMED) model -- $(MAKE) --no-print-directory -k test-model
	-@$(TIMED) cd_model -- $(MAKE) --no-print-directory -k cd-test-model

ci-checks:
	-@$(TIMED) lint -- $(MAKE) --no-print-directory -k -j$(JOBS) lint-steps elab-steps
	-@$(TIMED) units -- $(MAKE) --no-print-directory -k test-units
	-@$(TIMED) eq_units -- $(MAKE) --no-print-directory -k eq-test-units
	-@$(TIMED) cd_units -- $(MAKE) --no-print-directory -k cd-test-units

# Lint
lint:
	@rm -rf $(RESULTS_DIR)/lint
	-@$(MAKE) --no-print-directory -k lint-steps
	@$(SUMMARY) lint

lint-steps: $(BUILD_NAMES:%=lint-verilator-%) $(BUILD_NAMES:%=lint-slang-%)

waivers_eq_full := lint/eq.vlt
waivers_eq_layout := lint/eq.vlt
waivers_cd_full := lint/cd.vlt
waivers_cd_layout := lint/cd.vlt

lint-verilator-%:
	@$(RECORD) lint/verilator-$* -- verilator --lint-only -Wall -Mdir $(BUILD)/lint/$* $(VERILATOR_WAIVERS) $(waivers_$*) \
	  -F $(list_$*) --top-module $(top_$*)

lint-slang-%:
	@$(RECORD) lint/slang-$* -- slang -q -Wextra -Werror --error-limit 0 -f $(SLANG_WAIVERS) -F $(list_$*) \
	  --top $(top_$*)

# Elaboration by synthesis
elab:
	@rm -rf $(RESULTS_DIR)/elab
	-@$(MAKE) --no-print-directory -k elab-steps
	@$(SUMMARY) elab

elab-steps: $(BUILD_NAMES:%=elab-%)

elab-%:
	@$(RECORD) elab/$* -- $(call elab_check,$(top_$*),$(list_$*))

# Simulation
test:
	@rm -rf $(RESULTS_DIR)/top $(RESULTS_DIR)/model $(RESULTS_DIR)/unit $(RESULTS_DIR)/eq_top \
	  $(RESULTS_DIR)/eq_model $(RESULTS_DIR)/eq_unit $(RESULTS_DIR)/cd_top $(RESULTS_DIR)/cd_model \
	  $(RESULTS_DIR)/cd_unit
	-@$(MAKE) --no-print-directory -k test-steps
	@$(SUMMARY) top model unit eq_top eq_model eq_unit cd_top cd_model cd_unit

test-steps: test-top test-targets test-model test-units eq-test-steps cd-test-steps

# The model writes one folder per case, and the testbench gets +case_dir=FOLDER. Every testbench prints
# TEST PASSED or TEST FAILED.
cases:
	@rm -rf $(CASES)
	@$(RECORD) top/make_cases -- $(MAKE_CASES)
	@$(RECORD) top/make_targets -- $(MAKE_TARGETS)
	@mkdir -p $(BUILD)/top
	@find $(CASES) -mindepth 1 -maxdepth 1 -type d -printf '%f\n' | sort \
	  | awk '{ print $$1, "$(SEED)", "$(CASE_ARG)$(CASES)/" $$1 }' >$(BUILD)/top/list.txt
	@if [ ! -s $(BUILD)/top/list.txt ]; then \
	  $(RECORD) top/cases -- sh -c 'echo "no case folders in $(CASES)"; exit 1'; fi

test-top: cases
	@$(RECORD) top/build -- $(call sim_build_check,$(top_files),$(TB_TOP))
	@$(call sim_batch,$(BUILD)/top/run,$(BUILD)/top/list.txt,$(top_files),$(TB_TOP))
	@$(JUDGE) top $(BUILD)/top/list.txt $(BUILD)/top/run

# The specification's targets, measured on the beats the RTL delivered (received.txt) in every target_ case.
# Each check prints its table into build/results/top/<case>/target.log.
test-targets:
	@names=$$(awk '$$1 ~ /^target_/ { print $$1 }' $(BUILD)/top/list.txt 2>/dev/null || true); \
	if [ -z "$$names" ]; then \
	  $(RECORD) top/targets -- sh -c 'echo "no target case in $(BUILD)/top/list.txt"; exit 1' || true; fi; \
	for name in $$names; do $(RECORD) top/$$name/target -- $(CHECK_TARGETS) $(CASES)/$$name || true; done

# We run the filter's one-LSB invariant on noise-free input and the Monte Carlo figures of the pilot
# judgement as checks of their own, so that either can be listed as a known issue without hiding the rest of
# the self-test.
FILTER_LSB_TEST := test_filter_within_one_lsb_noise_free_largest_pole
PILOT_TESTS := test_pilot_judgement_

test-model:
	-@$(RECORD) model/test_model -- $(MODEL_TEST) -s -k "not $(FILTER_LSB_TEST) and not $(PILOT_TESTS)"
	-@$(RECORD) model/filter_lsb_noise_free -- $(MODEL_TEST) -s -k "$(FILTER_LSB_TEST)"
	-@$(RECORD) model/pilot_judgement -- $(MODEL_TEST) -s -k "$(PILOT_TESTS)"

test-units:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(UNIT_NAMES:%=unit-%)

unit-%:
	@rm -rf $(BUILD)/unit/$*
	@mkdir -p $(BUILD)/unit/$*/vectors
	@$(if $(vectors_$*),$(RECORD) unit/$*-vectors -- $(call vectors_$*,$(BUILD)/unit/$*/vectors))
	@echo "$* $(SEED) $(call args_$*,$(BUILD)/unit/$*/vectors)" >$(BUILD)/unit/$*/list.txt
	@$(call sim_batch,$(BUILD)/unit/$*/run,$(BUILD)/unit/$*/list.txt,$(call unit_files,$*),tb_$*)
	@$(JUDGE) unit $(BUILD)/unit/$*/list.txt $(BUILD)/unit/$*/run

# The same cases under Verilator, from a random initial state
VERILATOR_DIR := $(BUILD)/verilator

test-verilator:
	@rm -rf $(RESULTS_DIR)/verilator $(VERILATOR_DIR)
	-@$(MAKE) --no-print-directory verilator-steps
	@$(SUMMARY) verilator

verilator-steps:
	@[ -s $(BUILD)/top/list.txt ] || $(MAKE) --no-print-directory cases
	@mkdir -p $(VERILATOR_DIR)/obj
	@$(RECORD) verilator/build -- verilator $(VERILATOR_TB_FLAGS) -j $(JOBS) -Mdir $(VERILATOR_DIR)/obj \
	  $(top_files) --top-module $(TB_TOP) -o sim
	@mkdir -p $(VERILATOR_DIR)/run
	@xargs -P $(JOBS) -L 1 bash -c 'timeout $(CASE_TIMEOUT) $(VERILATOR_DIR)/obj/sim +verilator+seed+$$1 \
	  +verilator+rand+reset+2 "$${@:2}" >$(VERILATOR_DIR)/run/$$0.log 2>&1; \
	  echo $$? >$(VERILATOR_DIR)/run/$$0.rc' <$(BUILD)/top/list.txt
	@$(JUDGE) verilator $(BUILD)/top/list.txt $(VERILATOR_DIR)/run

# One test on a given RTL folder, for mutants: make check-one TEST=top/<case> or TEST=unit/<name>, and
# likewise eq_top/, eq_unit/, cd_top/ and cd_unit/
test_kind = $(firstword $(subst /, ,$(TEST)))
test_name = $(lastword $(subst /, ,$(TEST)))
one_top = $(strip $(if $(filter top,$(test_kind)),$(TB_TOP),$(if $(filter eq_top,$(test_kind)),$(EQ_TB_TOP),\
  $(if $(filter cd_top,$(test_kind)),$(CD_TB_TOP),tb_$(test_name)))))
one_files = $(if $(filter top,$(test_kind)),$(top_files),$(if $(filter eq_top,$(test_kind)),$(eq_top_files),\
  $(if $(filter eq_unit,$(test_kind)),$(call eq_unit_files,$(test_name)),\
  $(if $(filter cd_top,$(test_kind)),$(cd_top_files),\
  $(if $(filter cd_unit,$(test_kind)),$(call cd_unit_files,$(test_name)),$(call unit_files,$(test_name)))))))
one_arg = $(if $(filter top,$(test_kind)),$(CASE_ARG)$(CASES)/$(test_name),\
  $(if $(filter eq_top,$(test_kind)),$(CASE_ARG)$(EQ_CASES)/$(test_name),\
  $(if $(filter eq_unit,$(test_kind)),$(call eq_unit_args,$(test_name),$(BUILD)/vectors),\
  $(if $(filter cd_top,$(test_kind)),$(CASE_ARG)$(CD_CASES)/$(test_name),\
  $(if $(filter cd_unit,$(test_kind)),$(call cd_unit_args,$(test_name),$(BUILD)/vectors),\
  $(call args_$(test_name),$(BUILD)/vectors))))))

check-one:
	@mkdir -p $(BUILD)/vectors
	@$(RECORD) build -- $(call sim_build_check,$(one_files),$(one_top))
	@$(if $(filter unit,$(test_kind)),$(if $(vectors_$(test_name)),$(call vectors_$(test_name),$(BUILD)/vectors)))
	@$(if $(filter eq_unit,$(test_kind)),$(if $(call eq_vectors,$(test_name)),$(PYTHON) \
	  $(call eq_vectors,$(test_name)) --out $(BUILD)/vectors))
	@$(if $(filter cd_unit,$(test_kind)),$(if $(call cd_vectors,$(test_name)),$(PYTHON) \
	  $(call cd_vectors,$(test_name)) --out $(BUILD)/vectors))
	@echo "$(test_name) $(SEED) $(one_arg)" >$(BUILD)/one.txt
	@$(call sim_batch,$(BUILD)/one,$(BUILD)/one.txt,$(one_files),$(one_top))
	@$(JUDGE) test $(BUILD)/one.txt $(BUILD)/one

# Mutants, deliberate faults in copies of the RTL
mutants:
	@rm -rf $(RESULTS_DIR)/mutant
	-@$(MAKE) --no-print-directory mutant-steps
	@$(SUMMARY) mutant

mutant-steps:
	-@$(MAKE) --no-print-directory engine-mutant-steps
	-@$(MAKE) --no-print-directory eq-mutant-steps
	@$(MAKE) --no-print-directory cd-mutant-steps

.PHONY: engine-mutant-steps eq-mutant-steps cd-mutant-steps

engine-mutant-steps:
	@$(PYTHON) scripts/mutants.py run --units "$(MUTANT_UNITS)" --results $(RESULTS_DIR)/mutant \
	  --build $(BUILD)/mutants --cases $(CASES) --jobs $(JOBS)

eq-mutant-steps:
	@[ -s $(EQ_BUILD)/top/list.txt ] || $(MAKE) --no-print-directory eq-cases
	@$(PYTHON) scripts/mutants.py --table $(EQ_MUTANT_TABLE) run --units "$(EQ_MUTANT_UNITS)" \
	  --results $(RESULTS_DIR)/mutant --build $(BUILD)/mutants --cases $(CASES) --eq-cases $(EQ_CASES) \
	  --jobs $(JOBS)

# Synthesis of the full build at the slow corner, outside CI. The units stay apart in the netlist for the
# area table. Their insides are flattened, because keeping every filter multiply apart cost the filter a
# sixth of its area, so the report counts products in the word-level design instead.
SYNTH_DIR ?= $(BUILD)/synth
SYNTH_SDC ?= syn/cpr.sdc
SYNTH_KEEP := cpr_regs cpr_monitors cpr_ingress cpr_freq* cpr_modrem cpr_wiener cpr_unwrap cpr_derot cpr_pipe
SYNTH_LANES := 48
AREA_LIMIT_MM2 := 0.45
FILTER_MULTIPLY_LIMIT := 10

synth:
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@start=$$(date +%s); \
	  $(call synth_run,$(top_full),$(list_full),$(SYNTH_SDC),$(SYNTH_DIR),$(SYNTH_KEEP)) \
	    >$(SYNTH_DIR)/synth.log 2>&1 || { tail -n 20 $(SYNTH_DIR)/synth.log; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) >$(SYNTH_DIR)/wall_seconds.txt
	@$(call synth_log_figures,$(SYNTH_DIR)/synth.log,$(SYNTH_DIR)/synth_log.txt)
	@$(PYTHON) scripts/synth_report.py --dir $(SYNTH_DIR) --top $(top_full) --lanes $(SYNTH_LANES) \
	  --area-limit $(AREA_LIMIT_MM2) --multiply-limit $(FILTER_MULTIPLY_LIMIT) --out $(SYNTH_DIR)/report.txt
	@cat $(SYNTH_DIR)/report.txt

# Gate-level simulation of the 12-lane build, outside CI. The netlist takes the place of the RTL of
# cpr_top_layout under the top-level testbench, every flip-flop starts at X, and the cases come from the
# model's 12-lane build. The same cases run on the RTL first, so that a case that fails there is seen as such.
# GLS_NETLIST names another netlist, such as the routed one.
GLS_DIR ?= $(BUILD)/gls
GLS_SYNTH_DIR ?= $(GLS_DIR)/synth
GLS_NETLIST ?= $(GLS_SYNTH_DIR)/$(top_layout).v
GLS_CASES ?= noise_free_qpsk reset_mid_traffic restart_mid_traffic backpressure_random qam16_basic frame_starts \
  reset_held_transfers
GLS_TIMEOUT ?= 1800
GLS_FILES = $(GLS_NETLIST) -F dv/gls/gls.f
GLS_RTL_FILES = +define+CPR_TB_LAYOUT -F $(list_layout) -F $(TB_LIST)

.PHONY: gls gls-steps gls-synth equiv

gls:
	@rm -rf $(RESULTS_DIR)/gls $(GLS_DIR)/cases $(GLS_DIR)/rtl $(GLS_DIR)/netlist
	-@$(MAKE) --no-print-directory gls-steps
	@$(SUMMARY) gls

gls-steps: CASE_TIMEOUT = $(GLS_TIMEOUT)
gls-steps:
	@$(RECORD) gls/netlist -- sh -c 'ls -l $(GLS_NETLIST) && test -s $(GLS_NETLIST)'
	@$(RECORD) gls/make_cases -- env CPR_BUILD=layout $(PYTHON) dv/model/make_cases.py --out $(GLS_DIR)/cases \
	  $(GLS_CASES)
	@for name in $(GLS_CASES); do echo "$$name $(SEED) $(CASE_ARG)$(GLS_DIR)/cases/$$name"; done \
	  >$(GLS_DIR)/list.txt
	@$(call sim_batch,$(GLS_DIR)/rtl,$(GLS_DIR)/list.txt,$(GLS_RTL_FILES),$(TB_TOP))
	@$(JUDGE) gls/rtl $(GLS_DIR)/list.txt $(GLS_DIR)/rtl
	@$(call gls_batch,$(GLS_DIR)/netlist,$(GLS_DIR)/list.txt,$(GLS_FILES),$(TB_TOP))
	@$(JUDGE) gls/netlist $(GLS_DIR)/list.txt $(GLS_DIR)/netlist

# The 12-lane build synthesized as the router gets it, with the stages that guide the equivalence checker
gls-synth:
	@rm -rf $(GLS_SYNTH_DIR)
	@mkdir -p $(GLS_SYNTH_DIR)
	@start=$$(date +%s); \
	  $(call synth_run,$(top_layout),$(list_layout),$(SYNTH_SDC),$(GLS_SYNTH_DIR),,$(GLS_SYNTH_DIR)/stages) \
	    >$(GLS_SYNTH_DIR)/synth.log 2>&1 || { tail -n 20 $(GLS_SYNTH_DIR)/synth.log; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) >$(GLS_SYNTH_DIR)/wall_seconds.txt

# Equivalence of the 12-lane netlist to its RTL, outside CI. EQUIV_STAGES must come from the synthesis that
# wrote the netlist the router started from. Only a proof passes, and a run without an answer fails.
EQUIV_DIR ?= $(BUILD)/equiv
EQUIV_NETLIST ?= $(GLS_NETLIST)
EQUIV_STAGES ?= $(GLS_SYNTH_DIR)/stages
# The checker stops itself at its budget, and this limit catches a run that does not
EQUIV_TIMEOUT ?= $(shell echo $$(( $(EQUIV_WALL_S) + 900 )))

equiv:
	@rm -rf $(RESULTS_DIR)/equiv
	-@$(RESULTS) run --timeout $(EQUIV_TIMEOUT) equiv/$(top_layout) -- $(call equiv_run,$(EQUIV_DIR)/$(top_layout),$(top_layout),\
	  $(list_layout),$(EQUIV_NETLIST),$(EQUIV_STAGES))
	@$(SUMMARY) equiv

# Place and route of the 12-lane build under the stock OpenROAD flow for ASAP7, outside CI. Synthesis is that
# of make synth with no module kept apart. The routed netlist, its constraints and parasitics and the
# flow's reports are copied to build/pnr/out, which gate-level simulation and equivalence read, with the
# stages of the synthesis that the equivalence checker needs.
PNR_DIR ?= $(BUILD)/pnr
PNR_CONFIG ?= syn/layout/config.mk
PNR_CORES ?= 4
PNR_FLOW_DIR := $(PNR_DIR)/flow
PNR_OUT := $(PNR_DIR)/out
PNR_PERIOD_PS := 2777

.PHONY: pnr pnr-synth pnr-flow pnr-report

pnr:
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-flow
	@$(MAKE) --no-print-directory pnr-report

pnr-synth: SYNTH_THREADS = $(PNR_CORES)
pnr-synth:
	@rm -rf $(PNR_DIR)/synth
	@mkdir -p $(PNR_DIR)/synth
	@start=$$(date +%s); \
	  $(call synth_run,$(top_layout),$(list_layout),$(SYNTH_SDC),$(PNR_DIR)/synth,,$(PNR_DIR)/synth/stages) \
	    >$(PNR_DIR)/synth/synth.log 2>&1 || { tail -n 20 $(PNR_DIR)/synth/synth.log; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) >$(PNR_DIR)/synth/wall_seconds.txt

# The last routed result stays in build/pnr/out until a new one is complete
pnr-flow:
	@rm -rf $(PNR_FLOW_DIR)
	@mkdir -p $(PNR_FLOW_DIR)
	@start=$$(date +%s); \
	  $(call pnr_run,$(PNR_CONFIG),$(PNR_DIR)/synth/$(top_layout).v,$(SYNTH_SDC),$(PNR_FLOW_DIR),$(PNR_CORES)) \
	    >$(PNR_FLOW_DIR)/flow.log 2>&1 || { tail -n 30 $(PNR_FLOW_DIR)/flow.log; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) >$(PNR_FLOW_DIR)/wall_seconds.txt
	@rm -rf $(PNR_OUT)
	@mkdir -p $(PNR_OUT)
	@for name in 6_final.v 6_final.sdc 6_final.spef 6_final.def; do \
	  cp $(PNR_FLOW_DIR)/results/$$name $(PNR_OUT)/$${name/6_final/$(top_layout)}; done
	@cp -r $(PNR_FLOW_DIR)/reports $(PNR_OUT)/reports
	@if [ -d $(PNR_DIR)/synth/stages ]; then cp -r $(PNR_DIR)/synth/stages $(PNR_OUT)/stages; fi

pnr-report:
	@$(PYTHON) scripts/pnr_check.py --flow $(PNR_FLOW_DIR) --synth $(PNR_DIR)/synth --period $(PNR_PERIOD_PS) \
	  --corners WC BC --out $(PNR_OUT)/summary.txt

# Formal proofs, and a random run of the same harnesses in the simulator. Each run is a file
# formal/<name>.sby and one of its tasks. An undecided or timed-out proof fails. A run's time limit in seconds
# is formal_timeout_<run> where it has one, and FORMAL_TIMEOUT otherwise.
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1200
FORMAL_RUNS := cpr_stream_order.prove cpr_stream_order.cover cpr_slip.prove cpr_slip.prove_full \
  cpr_slip.cover cpr_ingress_slots.prove cpr_ingress_slots.cover cpr_top_order.prove cpr_top_order.bmc \
  cpr_top_order.bmc_counts cpr_top_order.cover
formal_timeout_cpr_top_order.prove := 660
formal_timeout_cpr_top_order.bmc := 1600
formal_timeout_cpr_top_order.bmc_counts := 1600
formal_timeout_cpr_top_order.cover := 660
# The equalizer's runs
FORMAL_EQ_RUNS := cpr_eq_order.prove cpr_eq_order.cover cpr_eq_taps.prove cpr_eq_taps.changes cpr_eq_taps.adapt \
  cpr_eq_taps.moves cpr_eq_taps.cover cpr_eq_top_order.prove cpr_eq_top_order.bmc cpr_eq_top_order.cover
formal_timeout_cpr_eq_top_order.prove := 600
formal_timeout_cpr_eq_taps.cover := 1200
formal_timeout_cpr_eq_top_order.cover := 900
formal_timeout_cpr_eq_top_order.bmc := 1200
FORMAL_SIM_FILES := -F $(RTL_DIR)/cpr_layout.f -F formal/fv.f formal/tb_cpr_fv.sv
FORMAL_EQ_SIM_FILES := -F $(RTL_DIR)/eq/cpr_eq_layout.f -F formal/eq/fv.f formal/eq/tb_cpr_eq_fv.sv

.PHONY: formal formal-steps formal-sim formal-eq-sim

formal:
	@rm -rf $(RESULTS_DIR)/formal $(FORMAL_DIR)
	-@$(MAKE) --no-print-directory -k -j$(JOBS) formal-steps
	@$(SUMMARY) formal

# The longest runs start first, so that none of them is left to run alone at the end
FORMAL_FIRST := formal-run-cpr_top_order.bmc_counts formal-run-cpr_top_order.bmc formal-run-cpr_top_order.cover \
  formal-eq-run-cpr_eq_top_order.bmc formal-eq-run-cpr_eq_top_order.cover formal-eq-run-cpr_eq_top_order.prove \
  formal-run-cpr_slip.prove_full formal-run-cpr_top_order.prove

formal-steps: $(FORMAL_FIRST) $(FORMAL_RUNS:%=formal-run-%) $(FORMAL_EQ_RUNS:%=formal-eq-run-%) formal-sim \
  formal-eq-sim

formal-run-%:
	@mkdir -p $(FORMAL_DIR)
	@$(RESULTS) run --quiet --timeout $(or $(formal_timeout_$*),$(FORMAL_TIMEOUT)) formal/$* -- \
	  sby -f formal/$(basename $*).sby \
	  -d $(FORMAL_DIR)/$* $(patsubst .%,%,$(suffix $*))

formal-eq-run-%:
	@mkdir -p $(FORMAL_DIR)/eq
	@$(RESULTS) run --quiet --timeout $(or $(formal_timeout_$*),$(FORMAL_TIMEOUT)) formal/eq/$* -- \
	  sby -f formal/eq/$(basename $*).sby \
	  -d $(FORMAL_DIR)/eq/$* $(patsubst .%,%,$(suffix $*))

formal-sim:
	@mkdir -p $(FORMAL_DIR)/sim
	@echo "tb_cpr_fv $(SEED)" >$(FORMAL_DIR)/sim/list.txt
	@$(call sim_batch,$(FORMAL_DIR)/sim/run,$(FORMAL_DIR)/sim/list.txt,$(FORMAL_SIM_FILES),tb_cpr_fv)
	@$(JUDGE) formal $(FORMAL_DIR)/sim/list.txt $(FORMAL_DIR)/sim/run

formal-eq-sim:
	@mkdir -p $(FORMAL_DIR)/eq_sim
	@echo "tb_cpr_eq_fv $(SEED)" >$(FORMAL_DIR)/eq_sim/list.txt
	@$(call sim_batch,$(FORMAL_DIR)/eq_sim/run,$(FORMAL_DIR)/eq_sim/list.txt,$(FORMAL_EQ_SIM_FILES),tb_cpr_eq_fv)
	@$(JUDGE) formal $(FORMAL_DIR)/eq_sim/list.txt $(FORMAL_DIR)/eq_sim/run

# The compensator's runs, the longest first. The two runs on the layout top take six to eight minutes beside
# the other lanes, and their limits leave room for a loaded machine.
FORMAL_CD_RUNS := cpr_cd_top_order.cover cpr_cd_top_order.bmc cpr_cd_bank.cover cpr_cd_bank.prove \
  cpr_cd_top_order.prove cpr_cd_order.data cpr_cd_order.cover cpr_cd_order.prove
formal_timeout_cpr_cd_top_order.cover := 1500
formal_timeout_cpr_cd_top_order.bmc := 1500
formal_timeout_cpr_cd_bank.cover := 1200
formal_timeout_cpr_cd_bank.prove := 1200
formal_timeout_cpr_cd_top_order.prove := 600
formal_timeout_cpr_cd_order.data := 600
formal_timeout_cpr_cd_order.cover := 600
formal_timeout_cpr_cd_order.prove := 600
FORMAL_CD_SIM_FILES := -F $(RTL_DIR)/cd/cpr_cd_layout.f -F formal/cd/fv.f formal/cd/tb_cpr_cd_fv.sv

.PHONY: formal-cd-sim

formal-steps: $(FORMAL_CD_RUNS:%=formal-cd-run-%) formal-cd-sim

formal-cd-run-%:
	@mkdir -p $(FORMAL_DIR)/cd
	@$(RESULTS) run --quiet --timeout $(or $(formal_timeout_$*),$(FORMAL_TIMEOUT)) formal/cd/$* -- \
	  sby -f formal/cd/$(basename $*).sby \
	  -d $(FORMAL_DIR)/cd/$* $(patsubst .%,%,$(suffix $*))

formal-cd-sim:
	@mkdir -p $(FORMAL_DIR)/cd_sim
	@echo "tb_cpr_cd_fv $(SEED)" >$(FORMAL_DIR)/cd_sim/list.txt
	@$(call sim_batch,$(FORMAL_DIR)/cd_sim/run,$(FORMAL_DIR)/cd_sim/list.txt,$(FORMAL_CD_SIM_FILES),tb_cpr_cd_fv)
	@$(JUDGE) formal $(FORMAL_DIR)/cd_sim/list.txt $(FORMAL_DIR)/cd_sim/run

# Line and branch coverage of the RTL over every case
# Verilator's line coverage also counts the arms of every if, case and ?: as branch points, which the report
# totals apart from the lines. We split functions at 1000 statements, because the counters made one
# evaluation function so large that the compiler ran for over 15 minutes on it. The testbench's cover points
# are counted with the user coverage, and every one listed in COVER_POINTS must be hit.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_GOAL ?= 90
COVERAGE_EXCLUSIONS ?= dv/coverage_exclusions.txt
COVER_POINTS ?= dv/tb/cover_points.txt
COVERAGE_BUILD_TIMEOUT ?= 1200

.PHONY: coverage coverage-steps

coverage:
	@rm -rf $(RESULTS_DIR)/coverage $(COVERAGE_DIR) $(RESULTS_DIR)/eq_coverage $(EQ_COVERAGE_DIR) \
	  $(RESULTS_DIR)/cd_coverage $(CD_COVERAGE_DIR)
	-@$(MAKE) --no-print-directory coverage-steps
	-@$(MAKE) --no-print-directory eq-coverage-steps
	-@$(MAKE) --no-print-directory cd-coverage-steps
	@$(SUMMARY) coverage eq_coverage cd_coverage

coverage-steps:
	@[ -s $(BUILD)/top/list.txt ] || $(MAKE) --no-print-directory cases
	@mkdir -p $(COVERAGE_DIR)/obj $(COVERAGE_DIR)/run
	@$(RESULTS) run --quiet --timeout $(COVERAGE_BUILD_TIMEOUT) coverage/build -- verilator $(VERILATOR_TB_FLAGS) \
	  --coverage-line --coverage-user --output-split-cfuncs 1000 -j $(JOBS) -Mdir $(COVERAGE_DIR)/obj \
	  $(top_files) --top-module $(TB_TOP) -o sim
	@xargs -P $(JOBS) -L 1 bash -c 'timeout $(CASE_TIMEOUT) $(COVERAGE_DIR)/obj/sim +verilator+seed+$$1 \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(COVERAGE_DIR)/run/$$0.dat "$${@:2}" \
	  >$(COVERAGE_DIR)/run/$$0.log 2>&1; echo $$? >$(COVERAGE_DIR)/run/$$0.rc' <$(BUILD)/top/list.txt
	@$(JUDGE) coverage $(BUILD)/top/list.txt $(COVERAGE_DIR)/run
	@$(RECORD) coverage/merge -- sh -c 'ls $(COVERAGE_DIR)/run/*.dat >/dev/null && \
	  verilator_coverage --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/run/*.dat'
	-@$(RESULTS) run coverage/report -- $(PYTHON) scripts/coverage_report.py $(COVERAGE_DIR)/merged.dat \
	  --rtl $(RTL_DIR) --exclusions $(COVERAGE_EXCLUSIONS) --goal $(COVERAGE_GOAL) \
	  --missed $(COVERAGE_DIR)/missed.txt
	@$(RESULTS) run coverage/cover_points -- $(PYTHON) scripts/coverage_report.py $(COVERAGE_DIR)/merged.dat \
	  --cover-points $(COVER_POINTS)

# Every command that the checks call
check-tools:
	@for tool in $(TOOL_COMMANDS) verilator slang $(PYTHON) shuf timeout; do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done

# Formatting, outside CI
format-check:
	@verible-verilog-format --inplace --verify $(FORMAT_FILES)

clean:
	rm -rf $(BUILD)

# Butterfly equalizer
# The equalizer has its own cases, testbench, unit testbenches, model checks, coverage and proofs. Its
# results go to the groups eq_top, eq_unit, eq_model and eq_coverage, next to the engine's.
EQ_BUILD ?= $(BUILD)/eq
EQ_CASES ?= $(EQ_BUILD)/cases
EQ_TB_LIST ?= dv/eq/tb/tb.f
EQ_TB_TOP ?= tb_cpr_eq_top
EQ_MAKE_CASES ?= $(PYTHON) dv/eq/model/make_cases.py --out $(EQ_CASES)
EQ_TARGETS ?= $(PYTHON) dv/eq/model/eq_targets.py
EQ_MODEL_TESTS ?= dv/eq/model/test_cases_model.py dv/eq/model/test_targets_model.py
# The case writer takes about four minutes on 8 free cores, and the model's target tests, with the runs of the
# input range, about six
EQ_MODEL_TIMEOUT ?= 1800
EQ_MUTANT_TABLE ?= dv/eq/mutants.tsv
EQ_MUTANT_UNITS ?= eq_ingress eq_fir eq_output eq_error eq_grad eq_taps eq_regs
eq_top_files = -F $(RTL_DIR)/eq/cpr_eq.f -F $(EQ_TB_LIST)

# Unit testbenches: dv/eq/unit/tb_<unit>.sv with top module tb_<unit>, built with rtl/eq/cpr_eq.f and
# dv/eq/unit/tb_<unit>.f if present. A unit cpr_eq_<name> with dv/eq/unit/<name>_vectors.py gets its
# vectors written by that script with --out FOLDER, and its testbench gets +vectors=FOLDER.
EQ_UNIT_NAMES := $(patsubst dv/eq/unit/tb_%.sv,%,$(wildcard dv/eq/unit/tb_*.sv))
eq_vectors = $(wildcard dv/eq/unit/$(patsubst cpr_eq_%,%,$(1))_vectors.py)
eq_unit_args = $(if $(call eq_vectors,$(1)),+vectors=$(2))
eq_unit_files = -F $(RTL_DIR)/eq/cpr_eq.f $(if $(wildcard dv/eq/unit/tb_$(1).f),-F dv/eq/unit/tb_$(1).f) \
  dv/eq/unit/tb_$(1).sv

.PHONY: eq-test eq-test-steps eq-cases eq-test-top eq-test-targets eq-test-model eq-test-units
.PHONY: eq-coverage eq-coverage-steps

eq-test:
	@rm -rf $(RESULTS_DIR)/eq_top $(RESULTS_DIR)/eq_model $(RESULTS_DIR)/eq_unit
	-@$(MAKE) --no-print-directory -k eq-test-steps
	@$(SUMMARY) eq_top eq_model eq_unit

eq-test-steps: eq-test-top eq-test-targets eq-test-model eq-test-units

eq-cases:
	@rm -rf $(EQ_CASES)
	@$(RESULTS) run --quiet --timeout $(EQ_MODEL_TIMEOUT) eq_top/make_cases -- $(EQ_MAKE_CASES)
	@mkdir -p $(EQ_BUILD)/top
	@find $(EQ_CASES) -mindepth 1 -maxdepth 1 -type d -printf '%f\n' | sort \
	  | awk '{ print $$1, "$(SEED)", "$(CASE_ARG)$(EQ_CASES)/" $$1 }' >$(EQ_BUILD)/top/list.txt
	@if [ ! -s $(EQ_BUILD)/top/list.txt ]; then \
	  $(RECORD) eq_top/cases -- sh -c 'echo "no case folders in $(EQ_CASES)"; exit 1'; fi

eq-test-top: eq-cases
	@$(RECORD) eq_top/build -- $(call sim_build_check,$(eq_top_files),$(EQ_TB_TOP))
	@$(call sim_batch,$(EQ_BUILD)/top/run,$(EQ_BUILD)/top/list.txt,$(eq_top_files),$(EQ_TB_TOP))
	@$(JUDGE) eq_top $(EQ_BUILD)/top/list.txt $(EQ_BUILD)/top/run

# The specification's targets, measured on the beats the RTL delivered in every case that names targets
eq-test-targets:
	@names=$$(grep -l '"targets"' dv/eq/tests/cases/*.json 2>/dev/null | xargs -r -n1 basename | sed 's/\.json$$//'); \
	if [ -z "$$names" ]; then \
	  $(RECORD) eq_top/targets -- sh -c 'echo "no case with targets in $(EQ_CASES)"; exit 1' || true; fi; \
	for name in $$names; do $(RECORD) eq_top/$$name/target -- $(EQ_TARGETS) $(EQ_CASES)/$$name || true; done

# The X-Y delay target and the 12-lane acquisition are recorded on their own, so that either can be listed as a
# known issue without hiding the other model checks
eq-test-model:
	-@$(RESULTS) run --quiet --timeout $(EQ_MODEL_TIMEOUT) eq_model/test_model -- $(PYTHON) -m pytest -q -s \
	  -p no:cacheprovider -k 'not test_row_centring and not test_cma_acquisition_layout' $(EQ_MODEL_TESTS)
	-@$(RESULTS) run --quiet --timeout $(EQ_MODEL_TIMEOUT) eq_model/test_row_centring -- $(PYTHON) -m pytest -q \
	  -s -p no:cacheprovider -k test_row_centring $(EQ_MODEL_TESTS)
	-@$(RESULTS) run --quiet --timeout $(EQ_MODEL_TIMEOUT) eq_model/test_acquisition_layout -- $(PYTHON) -m pytest \
	  -q -s -p no:cacheprovider -k test_cma_acquisition_layout $(EQ_MODEL_TESTS)

eq-test-units:
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(EQ_UNIT_NAMES:%=eq-unit-%)

eq-unit-%:
	@rm -rf $(EQ_BUILD)/unit/$*
	@mkdir -p $(EQ_BUILD)/unit/$*/vectors
	@$(if $(call eq_vectors,$*),$(RECORD) eq_unit/$*-vectors -- $(PYTHON) $(call eq_vectors,$*) \
	  --out $(EQ_BUILD)/unit/$*/vectors)
	@echo "$* $(SEED) $(call eq_unit_args,$*,$(EQ_BUILD)/unit/$*/vectors)" >$(EQ_BUILD)/unit/$*/list.txt
	@$(call sim_batch,$(EQ_BUILD)/unit/$*/run,$(EQ_BUILD)/unit/$*/list.txt,$(call eq_unit_files,$*),tb_$*)
	@$(JUDGE) eq_unit $(EQ_BUILD)/unit/$*/list.txt $(EQ_BUILD)/unit/$*/run

# Line and branch coverage of rtl/eq over the equalizer's top-level cases, as for the engine
EQ_COVERAGE_DIR := $(EQ_BUILD)/coverage
EQ_COVERAGE_EXCLUSIONS ?= dv/eq/coverage_exclusions.txt
EQ_COVER_POINTS ?= dv/eq/tb/cover_points.txt

eq-coverage:
	@rm -rf $(RESULTS_DIR)/eq_coverage $(EQ_COVERAGE_DIR)
	-@$(MAKE) --no-print-directory eq-coverage-steps
	@$(SUMMARY) eq_coverage

eq-coverage-steps:
	@[ -s $(EQ_BUILD)/top/list.txt ] || $(MAKE) --no-print-directory eq-cases
	@mkdir -p $(EQ_COVERAGE_DIR)/obj $(EQ_COVERAGE_DIR)/run
	@$(RESULTS) run --quiet --timeout $(COVERAGE_BUILD_TIMEOUT) eq_coverage/build -- verilator \
	  $(VERILATOR_TB_FLAGS) --coverage-line --coverage-user --output-split-cfuncs 1000 -j $(JOBS) \
	  -Mdir $(EQ_COVERAGE_DIR)/obj $(eq_top_files) --top-module $(EQ_TB_TOP) -o sim
	@xargs -P $(JOBS) -L 1 bash -c 'timeout $(CASE_TIMEOUT) $(EQ_COVERAGE_DIR)/obj/sim +verilator+seed+$$1 \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(EQ_COVERAGE_DIR)/run/$$0.dat "$${@:2}" \
	  >$(EQ_COVERAGE_DIR)/run/$$0.log 2>&1; echo $$? >$(EQ_COVERAGE_DIR)/run/$$0.rc' <$(EQ_BUILD)/top/list.txt
	@$(JUDGE) eq_coverage $(EQ_BUILD)/top/list.txt $(EQ_COVERAGE_DIR)/run
	@$(RECORD) eq_coverage/merge -- sh -c 'ls $(EQ_COVERAGE_DIR)/run/*.dat >/dev/null && \
	  verilator_coverage --write $(EQ_COVERAGE_DIR)/merged.dat $(EQ_COVERAGE_DIR)/run/*.dat'
	-@$(RESULTS) run eq_coverage/report -- $(PYTHON) scripts/coverage_report.py $(EQ_COVERAGE_DIR)/merged.dat \
	  --rtl $(RTL_DIR)/eq --exclusions $(EQ_COVERAGE_EXCLUSIONS) --goal $(COVERAGE_GOAL) \
	  --missed $(EQ_COVERAGE_DIR)/missed.txt
	@$(RESULTS) run eq_coverage/cover_points -- $(PYTHON) scripts/coverage_report.py \
	  $(EQ_COVERAGE_DIR)/merged.dat --rtl $(RTL_DIR)/eq --cover-points $(EQ_COVER_POINTS)

# Synthesis of the 48-lane equalizer at the slow corner, outside CI, with the units kept apart for the area
# table. The report counts the FIR's products in the word-level design.
EQ_SYNTH_DIR ?= $(EQ_BUILD)/synth
EQ_SYNTH_SDC ?= syn/eq/cpr_eq.sdc
EQ_SYNTH_KEEP := cpr_eq_regs cpr_eq_ingress cpr_eq_fir cpr_eq_output cpr_eq_error cpr_eq_tracker cpr_eq_grad \
  cpr_eq_taps
EQ_AREA_LIMIT_MM2 := 0.5

.PHONY: eq-synth

eq-synth:
	@rm -rf $(EQ_SYNTH_DIR)
	@mkdir -p $(EQ_SYNTH_DIR)
	@start=$$(date +%s); \
	  $(call synth_run,$(top_eq_full),$(list_eq_full),$(EQ_SYNTH_SDC),$(EQ_SYNTH_DIR),$(EQ_SYNTH_KEEP)) \
	    >$(EQ_SYNTH_DIR)/synth.log 2>&1 || { tail -n 20 $(EQ_SYNTH_DIR)/synth.log; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) >$(EQ_SYNTH_DIR)/wall_seconds.txt
	@$(call synth_log_figures,$(EQ_SYNTH_DIR)/synth.log,$(EQ_SYNTH_DIR)/synth_log.txt)
	@$(PYTHON) scripts/synth_report.py --dir $(EQ_SYNTH_DIR) --top $(top_eq_full) --lanes 48 \
	  --area-limit $(EQ_AREA_LIMIT_MM2) --filter-instance u_fir --out $(EQ_SYNTH_DIR)/report.txt
	@cat $(EQ_SYNTH_DIR)/report.txt

# Layout of the equalizer's 12-lane build under the stock OpenROAD flow for ASAP7, outside CI. The engine's
# recipes run with the equalizer's top, file list, constraints and flow settings, and write to build/eq/pnr.
# The routed netlist, its constraints, parasitics, reports and the synthesis stages end up in
# build/eq/pnr/out.
EQ_PNR_DIR ?= $(EQ_BUILD)/pnr
EQ_PNR_CONFIG ?= syn/eq/layout/config.mk
eq_pnr_settings = PNR_DIR=$(EQ_PNR_DIR) PNR_CONFIG=$(EQ_PNR_CONFIG) SYNTH_SDC=$(EQ_SYNTH_SDC) \
  top_layout=$(top_eq_layout) list_layout=$(list_eq_layout)

.PHONY: eq-pnr eq-pnr-synth eq-pnr-flow eq-pnr-report eq-equiv eq-gls eq-gls-steps

eq-pnr:
	@$(MAKE) --no-print-directory eq-pnr-synth
	@$(MAKE) --no-print-directory eq-pnr-flow
	@$(MAKE) --no-print-directory eq-pnr-report

eq-pnr-synth eq-pnr-flow eq-pnr-report:
	@$(MAKE) --no-print-directory $(patsubst eq-%,%,$@) $(eq_pnr_settings)

# Equivalence of the equalizer's 12-lane netlist to its RTL, outside CI. By default the netlist is the one
# synthesized for the router, and EQ_EQUIV_NETLIST with EQ_EQUIV_STAGES names the routed one. Only a proof
# passes.
EQ_EQUIV_DIR ?= $(EQ_BUILD)/equiv
EQ_EQUIV_NETLIST ?= $(EQ_PNR_DIR)/synth/$(top_eq_layout).v
EQ_EQUIV_STAGES ?= $(EQ_PNR_DIR)/synth/stages
EQ_EQUIV_THREADS ?= 4
EQ_EQUIV_WALL_S ?= 10800

eq-equiv: EQUIV_THREADS = $(EQ_EQUIV_THREADS)
eq-equiv: EQUIV_WALL_S = $(EQ_EQUIV_WALL_S)
eq-equiv:
	@rm -rf $(RESULTS_DIR)/eq_equiv
	-@$(RESULTS) run --timeout $(EQUIV_TIMEOUT) eq_equiv/$(top_eq_layout) -- $(call equiv_run,\
	  $(EQ_EQUIV_DIR)/$(top_eq_layout),$(top_eq_layout),$(list_eq_layout),$(EQ_EQUIV_NETLIST),$(EQ_EQUIV_STAGES))
	@$(SUMMARY) eq_equiv

# Gate-level simulation of the equalizer's 12-lane build, outside CI. The cases come from the model's
# 12-lane build and run first on the RTL and then on the netlist, by default the one synthesized for the
# router (EQ_GLS_NETLIST names another, such as the routed one). Every flip-flop of the netlist starts at X.
# The monitor of dv/eq/gls is bound into both runs and fails a case whose control outputs are unknown after
# reset. Each run must also show the monitor's closing line in every case, so that a monitor that was left
# out cannot pass.
EQ_GLS_DIR ?= $(EQ_BUILD)/gls
EQ_GLS_NETLIST ?= $(EQ_PNR_DIR)/synth/$(top_eq_layout).v
EQ_GLS_CASES ?= centre_spike_back_to_back reset_mid_traffic reset_under_backpressure gap_stall_same_a \
  register_map cma_acquire_qpsk reset_fall_mid_transfer cma_unity_gain
EQ_GLS_TIMEOUT ?= 3600
EQ_GLS_MONITOR := dv/eq/gls/cpr_eq_gls_monitor.sv
EQ_GLS_FILES = $(EQ_GLS_NETLIST) -F dv/eq/gls/gls.f
EQ_GLS_RTL_FILES = +define+CPR_EQ_TB_LAYOUT -F $(list_eq_layout) -F $(EQ_TB_LIST) $(EQ_GLS_MONITOR)
# $(call eq_gls_monitor_check,RUN)
eq_gls_monitor_check = $(RECORD) eq_gls/$(1)_monitor -- sh -c 'for name in $(EQ_GLS_CASES); do \
  grep -H "^gls monitor: [1-9]" $(EQ_GLS_DIR)/$(1)/$$name.log || { echo "$$name: no monitor line"; exit 1; }; done'

eq-gls:
	@rm -rf $(RESULTS_DIR)/eq_gls $(EQ_GLS_DIR)
	-@$(MAKE) --no-print-directory eq-gls-steps
	@$(SUMMARY) eq_gls

eq-gls-steps: CASE_TIMEOUT = $(EQ_GLS_TIMEOUT)
eq-gls-steps:
	@mkdir -p $(EQ_GLS_DIR)
	@$(RECORD) eq_gls/netlist -- sh -c 'ls -l $(EQ_GLS_NETLIST) && test -s $(EQ_GLS_NETLIST)'
	@$(RESULTS) run --quiet --timeout $(EQ_MODEL_TIMEOUT) eq_gls/make_cases -- env CPR_EQ_BUILD=layout \
	  $(PYTHON) dv/eq/model/make_cases.py --out $(EQ_GLS_DIR)/cases $(EQ_GLS_CASES)
	@for name in $(EQ_GLS_CASES); do echo "$$name $(SEED) $(CASE_ARG)$(EQ_GLS_DIR)/cases/$$name"; done \
	  >$(EQ_GLS_DIR)/list.txt
	@$(call sim_batch,$(EQ_GLS_DIR)/rtl,$(EQ_GLS_DIR)/list.txt,$(EQ_GLS_RTL_FILES),$(EQ_TB_TOP))
	@$(JUDGE) eq_gls/rtl $(EQ_GLS_DIR)/list.txt $(EQ_GLS_DIR)/rtl
	-@$(call eq_gls_monitor_check,rtl)
	@$(call gls_batch,$(EQ_GLS_DIR)/netlist,$(EQ_GLS_DIR)/list.txt,$(EQ_GLS_FILES),$(EQ_TB_TOP))
	@$(JUDGE) eq_gls/netlist $(EQ_GLS_DIR)/list.txt $(EQ_GLS_DIR)/netlist
	-@$(call eq_gls_monitor_check,netlist)

# Dispersion compensator
# The compensator has its own cases, testbench, unit testbenches, model checks, coverage and layout. Its
# results go to the groups cd_top, cd_unit, cd_model, cd_coverage, cd_synth, cd_gls and cd_equiv.
CD_BUILD ?= $(BUILD)/cd
CD_CASES ?= $(CD_BUILD)/cases
CD_CASE_DEFS ?= dv/cd/tests/cases
CD_TB_LIST ?= dv/cd/tb/tb.f
CD_TB_TOP ?= tb_cpr_cd_top
CD_CASE_WRITER ?= $(PYTHON) dv/cd/model/make_cases.py
CD_MAKE_CASES ?= $(CD_CASE_WRITER) --out $(CD_CASES)
CD_TARGETS ?= $(PYTHON) dv/cd/model/cd_targets.py
CD_MODEL_TESTS ?= $(wildcard dv/cd/model/test_*.py)
CD_MODEL_TIMEOUT ?= 600
CD_UNIT_DIR ?= dv/cd/unit
CD_MUTANT_TABLE ?= dv/cd/mutants.tsv
CD_MUTANT_UNITS ?= cd_regs cd_coef cd_ingress cd_fft cd_mult cd_output
cd_top_files = -F $(RTL_DIR)/cd/cpr_cd.f -F $(CD_TB_LIST)

# Unit testbenches: dv/cd/unit/tb_<module>.sv with top module tb_<module>, built with rtl/cd/cpr_cd.f and
# dv/cd/unit/tb_<module>.f if present. A module cpr_cd_<name> with dv/cd/unit/<name>_vectors.py gets its
# vectors written by that script with --out FOLDER, and its testbench gets +vectors=FOLDER.
CD_UNIT_NAMES = $(patsubst $(CD_UNIT_DIR)/tb_%.sv,%,$(wildcard $(CD_UNIT_DIR)/tb_*.sv))
cd_vectors = $(wildcard $(CD_UNIT_DIR)/$(patsubst cpr_cd_%,%,$(1))_vectors.py)
cd_unit_args = $(if $(call cd_vectors,$(1)),+vectors=$(2))
cd_unit_files = -F $(RTL_DIR)/cd/cpr_cd.f $(if $(wildcard $(CD_UNIT_DIR)/tb_$(1).f),-F $(CD_UNIT_DIR)/tb_$(1).f) \
  $(CD_UNIT_DIR)/tb_$(1).sv

.PHONY: cd-test cd-test-steps cd-cases cd-test-top cd-test-targets cd-test-model cd-test-units
.PHONY: cd-coverage cd-coverage-steps

cd-test:
	@rm -rf $(RESULTS_DIR)/cd_top $(RESULTS_DIR)/cd_model $(RESULTS_DIR)/cd_unit
	-@$(MAKE) --no-print-directory -k cd-test-steps
	@$(SUMMARY) cd_top cd_model cd_unit

cd-test-steps: cd-test-top cd-test-targets cd-test-model cd-test-units

# The case writer also checks the model's own output where a case asks for it, one line a check in
# model_checks.txt of the case folder. Each passed or failed check is recorded as cd_model/<case>/<check>, and
# a skipped one is printed with its reason.
cd-cases:
	@rm -rf $(CD_CASES) $(RESULTS_DIR)/cd_model/*/
	@$(RESULTS) run --quiet --timeout $(CD_MODEL_TIMEOUT) cd_top/make_cases -- $(CD_MAKE_CASES)
	@for file in $$(find $(CD_CASES) -mindepth 2 -maxdepth 2 -name model_checks.txt | sort); do \
	  name=$$(basename $$(dirname $$file)); mkdir -p $(RESULTS_DIR)/cd_model/$$name; \
	  awk -v dir=$(RESULTS_DIR)/cd_model/$$name -v case=$$name '{ label = $$2; sub(/:$$/, "", label); \
	    text = $$0; sub(/^[A-Z]+ [^ ]+ /, "", text); status = dir "/" label ".status" } \
	    $$1 == "PASS" { print "pass " > status; close(status) } \
	    $$1 == "FAIL" { print "fail " text > status; close(status); print "FAIL cd_model/" case "/" label } \
	    $$1 == "SKIP" { print "SKIP cd_model/" case "/" label ": " text }' $$file; done
	@mkdir -p $(CD_BUILD)/top
	@find $(CD_CASES) -mindepth 1 -maxdepth 1 -type d -printf '%f\n' | sort \
	  | awk '{ print $$1, "$(SEED)", "$(CASE_ARG)$(CD_CASES)/" $$1 }' >$(CD_BUILD)/top/list.txt
	@if [ ! -s $(CD_BUILD)/top/list.txt ]; then \
	  $(RECORD) cd_top/cases -- sh -c 'echo "no case folders in $(CD_CASES)"; exit 1'; fi

cd-test-top: cd-cases
	@$(RECORD) cd_top/build -- $(call sim_build_check,$(cd_top_files),$(CD_TB_TOP))
	@$(call sim_batch,$(CD_BUILD)/top/run,$(CD_BUILD)/top/list.txt,$(cd_top_files),$(CD_TB_TOP))
	@$(JUDGE) cd_top $(CD_BUILD)/top/list.txt $(CD_BUILD)/top/run

# The specification's targets, measured on the beats the RTL delivered in every case whose definition has a
# "targets" key. Each check is recorded as cd_top/<case>/target.
cd-test-targets:
	@names=$$( { grep -l '"targets"[[:space:]]*:' $(CD_CASE_DEFS)/*.json 2>/dev/null || true; } \
	  | xargs -r -n1 basename | sed 's/\.json$$//'); \
	if [ -z "$$names" ]; then \
	  $(RECORD) cd_top/targets -- sh -c 'echo "no case with targets in $(CD_CASE_DEFS)"; exit 1' || true; fi; \
	for name in $$names; do $(RECORD) cd_top/$$name/target -- sh -c 'test -d "$$1" || \
	  { echo "no case folder $$1"; exit 1; }; shift; exec "$$@"' check $(CD_CASES)/$$name \
	  $(CD_TARGETS) $(CD_CASES)/$$name || true; done

cd-test-model:
	-@$(RESULTS) run --quiet --timeout $(CD_MODEL_TIMEOUT) cd_model/test_model -- sh -c \
	  'test -n "$(CD_MODEL_TESTS)" || { echo "no model test in dv/cd/model"; exit 1; }; \
	  exec $(PYTHON) -m pytest -q -s -p no:cacheprovider $(CD_MODEL_TESTS)'

cd-test-units:
	@if [ -z "$(CD_UNIT_NAMES)" ]; then \
	  $(RECORD) cd_unit/testbenches -- sh -c 'echo "no unit testbench in $(CD_UNIT_DIR)"; exit 1' || true; \
	else $(MAKE) --no-print-directory -k -j$(JOBS) $(CD_UNIT_NAMES:%=cd-unit-%); fi

cd-unit-%:
	@rm -rf $(CD_BUILD)/unit/$*
	@mkdir -p $(CD_BUILD)/unit/$*/vectors
	@$(if $(call cd_vectors,$*),$(RECORD) cd_unit/$*-vectors -- $(PYTHON) $(call cd_vectors,$*) \
	  --out $(CD_BUILD)/unit/$*/vectors)
	@echo "$* $(SEED) $(call cd_unit_args,$*,$(CD_BUILD)/unit/$*/vectors)" >$(CD_BUILD)/unit/$*/list.txt
	@$(call sim_batch,$(CD_BUILD)/unit/$*/run,$(CD_BUILD)/unit/$*/list.txt,$(call cd_unit_files,$*),tb_$*)
	@$(JUDGE) cd_unit $(CD_BUILD)/unit/$*/list.txt $(CD_BUILD)/unit/$*/run

# Line and branch coverage of rtl/cd over the compensator's top-level cases, as for the engine
CD_COVERAGE_DIR := $(CD_BUILD)/coverage
CD_COVERAGE_EXCLUSIONS ?= dv/cd/coverage_exclusions.txt
CD_COVER_POINTS ?= dv/cd/tb/cover_points.txt

cd-coverage:
	@rm -rf $(RESULTS_DIR)/cd_coverage $(CD_COVERAGE_DIR)
	-@$(MAKE) --no-print-directory cd-coverage-steps
	@$(SUMMARY) cd_coverage

cd-coverage-steps:
	@[ -s $(CD_BUILD)/top/list.txt ] || $(MAKE) --no-print-directory cd-cases
	@mkdir -p $(CD_COVERAGE_DIR)/obj $(CD_COVERAGE_DIR)/run
	@$(RESULTS) run --quiet --timeout $(COVERAGE_BUILD_TIMEOUT) cd_coverage/build -- verilator \
	  $(VERILATOR_TB_FLAGS) --coverage-line --coverage-user --output-split-cfuncs 1000 -j $(JOBS) \
	  -Mdir $(CD_COVERAGE_DIR)/obj $(cd_top_files) --top-module $(CD_TB_TOP) -o sim
	@xargs -P $(JOBS) -L 1 bash -c 'timeout $(CASE_TIMEOUT) $(CD_COVERAGE_DIR)/obj/sim +verilator+seed+$$1 \
	  +verilator+rand+reset+2 +verilator+coverage+file+$(CD_COVERAGE_DIR)/run/$$0.dat "$${@:2}" \
	  >$(CD_COVERAGE_DIR)/run/$$0.log 2>&1; echo $$? >$(CD_COVERAGE_DIR)/run/$$0.rc' <$(CD_BUILD)/top/list.txt
	@$(JUDGE) cd_coverage $(CD_BUILD)/top/list.txt $(CD_COVERAGE_DIR)/run
	@$(RECORD) cd_coverage/merge -- sh -c 'ls $(CD_COVERAGE_DIR)/run/*.dat >/dev/null && \
	  verilator_coverage --write $(CD_COVERAGE_DIR)/merged.dat $(CD_COVERAGE_DIR)/run/*.dat'
	-@$(RESULTS) run cd_coverage/report -- $(PYTHON) scripts/coverage_report.py $(CD_COVERAGE_DIR)/merged.dat \
	  --rtl $(RTL_DIR)/cd --exclusions $(CD_COVERAGE_EXCLUSIONS) --goal $(COVERAGE_GOAL) \
	  --missed $(CD_COVERAGE_DIR)/missed.txt
	@$(RESULTS) run cd_coverage/cover_points -- $(PYTHON) scripts/coverage_report.py \
	  $(CD_COVERAGE_DIR)/merged.dat --rtl $(RTL_DIR)/cd --cover-points $(CD_COVER_POINTS)

# Mutants of the compensator, from their own table, on copies of the RTL folder
cd-mutant-steps:
	@[ -s $(CD_MUTANT_TABLE) ] || { $(RECORD) mutant/cd_table -- sh -c 'echo "no mutant table $(CD_MUTANT_TABLE)"; \
	  exit 1'; exit 1; }
	@[ -s $(CD_BUILD)/top/list.txt ] || $(MAKE) --no-print-directory cd-cases
	@$(PYTHON) scripts/mutants.py --table $(CD_MUTANT_TABLE) run --units "$(CD_MUTANT_UNITS)" \
	  --results $(RESULTS_DIR)/mutant --build $(BUILD)/mutants --rtl $(RTL_DIR) --cases $(CASES) \
	  --eq-cases $(EQ_CASES) --cd-cases $(CD_CASES) --jobs $(JOBS)

# Synthesis of the full compensator at the slow corner, outside CI, with the units kept apart for the area
# table. The four transforms are two variants of one module, so the table lists them by instance. The report
# counts each transform's twiddle products in the word-level design: a product of a signal by a constant
# that is not a power of two is one part of a twiddle product, and parts that share half their input bits or
# feed one register bit are one twiddle product.
CD_SYNTH_DIR ?= $(CD_BUILD)/synth
CD_SYNTH_SDC ?= syn/cd/cpr_cd.sdc
CD_SYNTH_KEEP := cpr_cd_regs cpr_cd_coef cpr_cd_ingress cpr_cd_fft cpr_cd_mult cpr_cd_output
CD_TRANSFORMS := u_fft_x u_fft_y u_ifft_x u_ifft_y
CD_AREA_LIMIT_MM2 := 0.3

.PHONY: cd-synth

cd-synth:
	@rm -rf $(CD_SYNTH_DIR) $(RESULTS_DIR)/cd_synth
	@mkdir -p $(CD_SYNTH_DIR)
	@start=$$(date +%s); \
	  $(call synth_run,$(top_cd_full),$(list_cd_full),$(CD_SYNTH_SDC),$(CD_SYNTH_DIR),$(CD_SYNTH_KEEP)) \
	    >$(CD_SYNTH_DIR)/synth.log 2>&1 || { tail -n 20 $(CD_SYNTH_DIR)/synth.log; \
	    $(RECORD) cd_synth/synthesis -- sh -c 'echo "synthesis failed, see $(CD_SYNTH_DIR)/synth.log"; exit 1'; \
	    exit 1; }; \
	  echo $$(( $$(date +%s) - start )) >$(CD_SYNTH_DIR)/wall_seconds.txt
	@$(RECORD) cd_synth/log_figures -- \
	  $(call synth_log_figures,$(CD_SYNTH_DIR)/synth.log,$(CD_SYNTH_DIR)/synth_log.txt)
	@$(RECORD) cd_synth/report -- $(PYTHON) scripts/synth_report.py --dir $(CD_SYNTH_DIR) --top $(top_cd_full) \
	  --size "96 samples a beat, N = 128" --area-limit $(CD_AREA_LIMIT_MM2) --twiddle-instances $(CD_TRANSFORMS) \
	  --estimate-per-unit --out $(CD_SYNTH_DIR)/report.txt
	@cat $(CD_SYNTH_DIR)/report.txt

# Layout of the compensator's layout build (N = 32) under the stock OpenROAD flow for ASAP7, outside CI. The
# engine's recipes run with the compensator's top, file list, constraints and flow settings, and write to
# build/cd/pnr. The routed netlist, its constraints, parasitics, reports and the synthesis stages end up in
# build/cd/pnr/out.
CD_PNR_DIR ?= $(CD_BUILD)/pnr
CD_PNR_CONFIG ?= syn/cd/layout/config.mk
cd_pnr_settings = PNR_DIR=$(CD_PNR_DIR) PNR_CONFIG=$(CD_PNR_CONFIG) SYNTH_SDC=$(CD_SYNTH_SDC) \
  top_layout=$(top_cd_layout) list_layout=$(list_cd_layout)

.PHONY: cd-pnr cd-pnr-synth cd-pnr-flow cd-pnr-report cd-equiv cd-gls cd-gls-steps

cd-pnr:
	@$(MAKE) --no-print-directory cd-pnr-synth
	@$(MAKE) --no-print-directory cd-pnr-flow
	@$(MAKE) --no-print-directory cd-pnr-report

cd-pnr-synth cd-pnr-flow cd-pnr-report:
	@$(MAKE) --no-print-directory $(patsubst cd-%,%,$@) $(cd_pnr_settings)

# Equivalence of the layout build's netlist to its RTL, outside CI. By default the netlist is the one
# synthesized for the router, and CD_EQUIV_NETLIST with CD_EQUIV_STAGES names the routed one. Only a proof
# passes.
CD_EQUIV_DIR ?= $(CD_BUILD)/equiv
CD_EQUIV_NETLIST ?= $(CD_PNR_DIR)/synth/$(top_cd_layout).v
CD_EQUIV_STAGES ?= $(CD_PNR_DIR)/synth/stages
CD_EQUIV_THREADS ?= 4
CD_EQUIV_WALL_S ?= 10800

cd-equiv: EQUIV_THREADS = $(CD_EQUIV_THREADS)
cd-equiv: EQUIV_WALL_S = $(CD_EQUIV_WALL_S)
cd-equiv:
	@rm -rf $(RESULTS_DIR)/cd_equiv
	-@$(RESULTS) run --timeout $(EQUIV_TIMEOUT) cd_equiv/$(top_cd_layout) -- $(call equiv_run,\
	  $(CD_EQUIV_DIR)/$(top_cd_layout),$(top_cd_layout),$(list_cd_layout),$(CD_EQUIV_NETLIST),$(CD_EQUIV_STAGES))
	@$(SUMMARY) cd_equiv

# Gate-level simulation of the layout build, outside CI. The cases come from the model's layout build and run
# first on the RTL and then on the netlist, by default the one synthesized for the router (CD_GLS_NETLIST
# names another, such as the routed one). Every flip-flop of the netlist starts at X. The monitor of dv/cd/gls
# is bound into both runs and fails a case whose control outputs are unknown after reset, and every case must
# show its closing line, so that a run without the monitor fails.
CD_GLS_DIR ?= $(CD_BUILD)/gls
CD_GLS_NETLIST ?= $(CD_PNR_DIR)/synth/$(top_cd_layout).v
CD_GLS_CASES ?= reset_state_pure_delay reset_mid_traffic reset_under_backpressure register_map apply_with_beat \
  gap_stall_same_a reset_transfers_across_fall
CD_GLS_TIMEOUT ?= 3600
CD_GLS_MONITOR ?= dv/cd/gls/cpr_cd_gls_monitor.sv
CD_GLS_LIST ?= dv/cd/gls/gls.f
CD_GLS_FILES = $(CD_GLS_NETLIST) -F $(CD_GLS_LIST)
CD_GLS_RTL_FILES = +define+CPR_CD_TB_LAYOUT -F $(list_cd_layout) -F $(CD_TB_LIST) $(CD_GLS_MONITOR)
# $(call cd_gls_monitor_check,RUN)
cd_gls_monitor_check = $(RECORD) cd_gls/$(1)_monitor -- sh -c 'for name in $(CD_GLS_CASES); do \
  grep -H "^gls monitor: [1-9]" $(CD_GLS_DIR)/$(1)/$$name.log || { echo "$$name: no monitor line"; exit 1; }; done'

cd-gls:
	@rm -rf $(RESULTS_DIR)/cd_gls $(CD_GLS_DIR)
	-@$(MAKE) --no-print-directory cd-gls-steps
	@$(SUMMARY) cd_gls

cd-gls-steps: CASE_TIMEOUT = $(CD_GLS_TIMEOUT)
cd-gls-steps:
	@mkdir -p $(CD_GLS_DIR)
	@$(RECORD) cd_gls/netlist -- sh -c 'ls -l $(CD_GLS_NETLIST) && test -s $(CD_GLS_NETLIST)'
	@$(RESULTS) run --quiet --timeout $(CD_MODEL_TIMEOUT) cd_gls/make_cases -- env CPR_CD_BUILD=layout \
	  $(CD_CASE_WRITER) --out $(CD_GLS_DIR)/cases $(CD_GLS_CASES)
	@for name in $(CD_GLS_CASES); do echo "$$name $(SEED) $(CASE_ARG)$(CD_GLS_DIR)/cases/$$name"; done \
	  >$(CD_GLS_DIR)/list.txt
	@$(call sim_batch,$(CD_GLS_DIR)/rtl,$(CD_GLS_DIR)/list.txt,$(CD_GLS_RTL_FILES),$(CD_TB_TOP))
	@$(JUDGE) cd_gls/rtl $(CD_GLS_DIR)/list.txt $(CD_GLS_DIR)/rtl
	-@$(call cd_gls_monitor_check,rtl)
	@$(call gls_batch,$(CD_GLS_DIR)/netlist,$(CD_GLS_DIR)/list.txt,$(CD_GLS_FILES),$(CD_TB_TOP))
	@$(JUDGE) cd_gls/netlist $(CD_GLS_DIR)/list.txt $(CD_GLS_DIR)/netlist
	-@$(call cd_gls_monitor_check,netlist)
