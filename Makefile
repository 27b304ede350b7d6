SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DELETE_ON_ERROR:

include tools/tools.mk
include dv/mutants/mutants.mk

TOP := zq_iq_top
CLOCK := clk_i
RESET := rst_ni
IQ_F := rtl/zq_iq.f
FE_TOP := zq_adc_feedline
FE_F := rtl/zq_adc_fe.f
ADC_TOP := zq_adc_top
ADC_F := rtl/zq_adc.f
MACROS_F := rtl/zq_macros_sim.f
SDC := syn/zq_iq.sdc
VLT := rtl/macros/lint_waivers.vlt $(wildcard rtl/lint_waivers.vlt)
SLANG_WAIVERS := $(wildcard rtl/lint_waivers.slang)
B := build
SYN_DIR := $(B)/synth
JOBS ?= $(NPROC)
TEST_TIMEOUT ?= 900
PNR_TARGET ?= finish
PNR_REDUCED_UNITS := zq_adc_feedline_reduced zq_iq_top_reduced
PNR_ADC_UNITS := zq_trig_select zq_trig_expander zq_record_join zq_param_flops zq_lane_merge zq_regfile_adc
PNR_IQ_UNITS := zq_lane zq_detector_assembler
PNR_UNITS ?= $(PNR_REDUCED_UNITS) $(PNR_ADC_UNITS) $(PNR_IQ_UNITS)
PNR_ROOT := $(B)/pnr
PNR_WORK = $(PNR_ROOT)/$(PNR_UNIT)
PNR_ROUTED = $(PNR_WORK)/results/asap7/$(PNR_UNIT)/base/6_final.v
# The reset synchronizer's cell is kept whole in the units that hold it, so
# that the equivalence check can take it as a box and prove it apart.
SYNC_CELL := zq_sync_cell
PNR_SYNC_UNITS := zq_iq_top_reduced
PNR_KEEP = $(if $(filter $(PNR_UNIT),$(PNR_SYNC_UNITS)),$(SYNC_CELL))
PNR_F = $(if $(filter $(PNR_UNIT),$(PNR_REDUCED_UNITS)),syn/$(PNR_UNIT).f,$(if $(filter $(PNR_UNIT),$(PNR_ADC_UNITS)),$(ADC_F),$(IQ_F)))

# coverage: every testbench of dv/tests/tests.list in Verilator
COV_DIR := $(B)/coverage
COV_CI_DIR := $(B)/coverage_ci
COV_CI_LIST := dv/tests/coverage_ci.list
COV_TESTS ?=
# The long-running benches are compiled at -O1 and the rest at -O0, which
# costs the least build and run time together (see the verification notes).
COV_OPT ?= -O0
COV_OPT_BENCHES ?= tb=-O1 tb_adc=-O1 tb_zq_adc_feedline=-O1 tb_zq_nco_mixer=-O1 tb_zq_sample_ingress=-O1 \
  tb_zq_cal_stats=-O1

MACRO_NAMES = $(shell cut -d' ' -f1 $(B)/macros.txt)
MACRO_FILES = $(shell cut -d' ' -f2 $(B)/macros.txt)


.PHONY: test-model
.PHONY: all lint lint-verilator lint-slang format-check elab synth synth-fe synth-adc equiv equiv-iq equiv-adc equiv-unit pnr pnr-unit pnr-flow pnr-equiv gate gate-iq gate-adc test accuracy-adc coverage coverage-ci formal formal-long sweep clean

all: lint elab test

$(B)/macros.txt: $(MACROS_F) $(wildcard rtl/macros/*)
	mkdir -p $(@D)
	scripts/macros.sh $(MACROS_F) > $@

# lint: the IQ build, the ADC build and the feedline as a unit of its own
lint: lint-verilator lint-slang

lint-verilator: $(IQ_F) $(ADC_F) $(FE_F) $(MACROS_F)
	verilator --lint-only -Wall --top-module $(TOP) $(VLT) -f $(MACROS_F) -f $(IQ_F)
	verilator --lint-only -Wall --top-module $(ADC_TOP) $(VLT) -f $(MACROS_F) -f $(ADC_F)
	verilator --lint-only -Wall --top-module $(FE_TOP) $(VLT) -f $(MACROS_F) -f $(FE_F)

lint-slang: $(IQ_F) $(ADC_F) $(FE_F) $(MACROS_F)
	slang --top $(TOP) -q -Werror --suppress-warnings 'rtl/macros/*' \
	  $(addprefix -f ,$(SLANG_WAIVERS)) -f $(MACROS_F) -f $(IQ_F)
	slang --top $(ADC_TOP) -q -Werror --suppress-warnings 'rtl/macros/*' \
	  $(addprefix -f ,$(SLANG_WAIVERS)) -f $(MACROS_F) -f $(ADC_F)
	slang --top $(FE_TOP) -q -Werror --suppress-warnings 'rtl/macros/*' \
	  $(addprefix -f ,$(SLANG_WAIVERS)) -f $(MACROS_F) -f $(FE_F)

format-check:
	files=$$(ls rtl/*.sv) && verible-verilog-format --verify --inplace $$files

# elaboration check
elab: $(IQ_F) $(ADC_F) $(FE_F) $(B)/macros.txt
	$(ELAB_CMD)
	$(call elab_cmd,$(ADC_TOP),$(ADC_F))
	$(call elab_cmd,$(FE_TOP),$(FE_F))

# synthesis
synth: $(IQ_F) $(SDC) $(B)/macros.txt
	rm -rf $(SYN_DIR) && mkdir -p $(SYN_DIR)
	for f in $(SYNTH_LIBS) $(SYNTH_LEFS); do [[ -f $$f ]] || { echo "synth: missing $$f" >&2; exit 1; }; done
	scripts/flist.sh $(IQ_F) > $(SYN_DIR)/files.f
	$(SYNTH_CMD) 2>&1 | tee $(SYN_DIR)/synth.log
	$(SYNTH_SUMMARY) $(SYN_DIR)/synth.log

# synthesis of one ADC feedline as a top of its own, and of the whole ADC build
synth-fe:
	$(MAKE) --no-print-directory synth TOP=$(FE_TOP) IQ_F=$(FE_F) SYN_DIR=$(B)/synth_fe

synth-adc:
	$(MAKE) --no-print-directory synth TOP=$(ADC_TOP) IQ_F=$(ADC_F) SYN_DIR=$(B)/synth_adc

# equivalence of each build's synthesized netlist to its RTL, unit by unit
# Each unit is synthesized as its own top with its build's configuration, and
# the other units of the list are black boxes in its netlist and reference, so
# the units of a list together cover the build. The ADC build is about 1.5
# million cells and is cut at its feedlines, its trigger units and the units
# of its lane group. The core and the lane group stay in the top's part,
# because a black box can't take their type parameters.
# The synchronizer cell is a unit of its own in both lists. Inside a top its
# output is then a free input, where the check could not pair its register
# with one of the reference to rule out pulses on the resets.
EQUIV_IQ_UNITS ?= zq_iq_top $(SYNC_CELL)
EQUIV_ADC_UNITS ?= zq_adc_top zq_adc_feedline zq_trig_select zq_trig_expander zq_record_join \
  zq_param_flops zq_lane zq_lane_merge $(SYNC_CELL)
EQUIV_ROOT := $(B)/equiv
EQUIV_WORK = $(EQUIV_ROOT)/$(EQUIV_BUILD)/$(EQUIV_UNIT)
EQUIV_F = $(if $(filter adc,$(EQUIV_BUILD)),$(ADC_F),$(IQ_F))
EQUIV_CFG = $(if $(filter $(SYNC_CELL),$(EQUIV_UNIT)),,Cfg=zq_pkg::$(if $(filter adc,$(EQUIV_BUILD)),ZqCfgAdc,ZqCfgIq))
EQUIV_BOXES = $(filter-out $(EQUIV_UNIT),$(if $(filter adc,$(EQUIV_BUILD)),$(EQUIV_ADC_UNITS),$(EQUIV_IQ_UNITS)))

equiv: equiv-iq equiv-adc

equiv-iq equiv-adc: $(B)/macros.txt
	build=$(@:equiv-%=%); units="$(if $(filter equiv-adc,$@),$(EQUIV_ADC_UNITS),$(EQUIV_IQ_UNITS))"; status=0; \
	for unit in $$units; do \
	  $(MAKE) --no-print-directory equiv-unit EQUIV_BUILD=$$build EQUIV_UNIT=$$unit || status=1; \
	done; \
	for unit in $$units; do cat $(EQUIV_ROOT)/$$build/$$unit/summary.txt || status=1; done; exit $$status

equiv-unit: TOP_PARAMS = $(EQUIV_CFG)
equiv-unit: BLACKBOXES = $(EQUIV_BOXES)
equiv-unit: $(B)/macros.txt
	[[ -n "$(EQUIV_BUILD)" && -n "$(EQUIV_UNIT)" ]] || { echo "equiv-unit: set EQUIV_BUILD and EQUIV_UNIT" >&2; exit 1; }
	rm -rf $(EQUIV_WORK) && mkdir -p $(EQUIV_WORK)
	start=$$(date +%s); status=0; \
	$(MAKE) --no-print-directory synth TOP=$(EQUIV_UNIT) IQ_F=$(EQUIV_F) SYN_DIR=$(EQUIV_WORK)/synth \
	  TOP_PARAMS=$(TOP_PARAMS) BLACKBOXES="$(BLACKBOXES)" > $(EQUIV_WORK)/synth.log 2>&1 || status=$$?; \
	synth_s=$$(( $$(date +%s) - start )); \
	[[ $$status -ne 0 ]] || { $(call equiv_rtl,$(EQUIV_WORK)/check,$(EQUIV_UNIT),$(EQUIV_WORK)/synth,$(EQUIV_WORK)/synth/files.f) \
	  > $(EQUIV_WORK)/equiv.log 2>&1 || status=$$?; }; \
	result=proved; [[ $$status -eq 0 ]] || result="not proved (exit $$status)"; \
	printf '%-4s %-20s %-24s synthesis %5d s, check %5d s\n' $(EQUIV_BUILD) $(EQUIV_UNIT) "$$result" $$synth_s \
	  $$(( $$(date +%s) - start - synth_s )) | tee $(EQUIV_WORK)/summary.txt; exit $$status

# place and route, unit by unit
# Both builds are past 40,000 cells. The IQ build is taken whole with 32
# channels, and one feedline whole with only its first tone brought out (the
# wrapper tops in syn/). The ADC build's own units, the lane and the
# assembler are each synthesized as their own top.
pnr: $(B)/macros.txt
	command -v $(PNR) > /dev/null || { echo "pnr: $(PNR) not found" >&2; exit 1; }
	status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || status=1; \
	done; syn/pnr_summary.sh $(foreach u,$(PNR_UNITS),$(PNR_ROOT)/$u/summary.txt) || status=1; exit $$status

pnr-unit: $(B)/macros.txt
	[[ -n "$(PNR_UNIT)" ]] || { echo "pnr-unit: set PNR_UNIT" >&2; exit 1; }
	rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	$(MAKE) --no-print-directory synth TOP=$(PNR_UNIT) IQ_F=$(PNR_F) SYN_DIR=$(PNR_WORK)/synth KEEP_MODULES="$(PNR_KEEP)"
	$(MAKE) --no-print-directory pnr-flow PNR_UNIT=$(PNR_UNIT)
	$(MAKE) --no-print-directory pnr-equiv PNR_UNIT=$(PNR_UNIT) IQ_F=$(PNR_WORK)/synth/files.f

pnr-flow:
	start=$$(date +%s); status=0; \
	$(PNR_CMD) $(PNR_TARGET) > $(PNR_WORK)/flow.log 2>&1 || status=$$?; \
	minutes=$$(awk -v s=$$(( $$(date +%s) - start )) 'BEGIN { printf "%.1f", s / 60 }'); \
	reports=$(PNR_WORK)/reports/asap7/$(PNR_UNIT)/base; \
	last_log=$$(ls -t $(PNR_WORK)/logs/asap7/$(PNR_UNIT)/base/*.log 2> /dev/null | head -1); \
	{ if [[ -f $$reports/signoff.rpt ]]; then \
	    cat $$reports/signoff.rpt; \
	  else \
	    printf '%-22s %s\n' unit $(PNR_UNIT); \
	    [[ ! -f $$reports/5_route_drc.rpt ]] || \
	      printf '%-22s %s\n' drc_violations "$$(grep -c '^violation type:' $$reports/5_route_drc.rpt || true)"; \
	  fi; \
	  printf '%-22s %s\n' run_time_min $$minutes; \
	  [[ $$status -eq 0 ]] || printf '%-22s %s\n' stopped_in "$$(basename "$$last_log" .log) (exit $$status)"; \
	} > $(PNR_WORK)/summary.txt; \
	cat $(PNR_WORK)/summary.txt; exit $$status

# equivalence of the routed netlist to the RTL, in two steps
# The synthesized netlist is proved against the RTL with the stages that
# synthesis wrote, and the routed netlist against the synthesized one. The
# stages lead to the synthesized netlist only, so a direct check of the routed
# netlist against the RTL finds nothing to follow where layout removed logic
# (the dead register copies of the reduced feedline) or rebuilt it.
# A module kept whole is a box in the first step and is proved against its
# own RTL from the same synthesized netlist.
pnr-equiv: KEEP_MODULES = $(PNR_KEEP)
pnr-equiv:
	status=0; { $(call equiv_rtl,$(PNR_WORK)/equiv_synth,$(PNR_UNIT),$(PNR_WORK)/synth,$(IQ_F)) || status=$$?; \
	  for module in $(KEEP_MODULES); do \
	    $(call equiv_module,$(PNR_WORK)/equiv_$$module,$$module,$(PNR_WORK)/synth/$(PNR_UNIT).v,$(IQ_F)) || status=$$?; \
	  done; \
	  $(call equiv_netlist,$(PNR_WORK)/equiv_routed,$(PNR_UNIT),$(PNR_WORK)/synth/$(PNR_UNIT).v,$(PNR_ROUTED)) || status=$$?; \
	} > $(PNR_WORK)/equiv.log 2>&1; \
	grep '^equiv:' $(PNR_WORK)/equiv.log || true; \
	result=proved; [[ $$status -eq 0 ]] || result="not proved (exit $$status)"; \
	printf '%-22s %s\n' equivalence "$$result" | tee -a $(PNR_WORK)/summary.txt; exit $$status

# gate level: one top-level test and a reset from unknown values on each
# build's synthesized netlist, with the platform's cell models
# ZQ_NETLIST takes out the testbench's reads inside the core, which a
# flattened netlist does not keep.
GATE_CELLS = $(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) $(ASAP7)/verilog/stdcell/empty.v
GATE_TIMEOUT ?= 7200

# $(call gate_run,BUILD,NETLIST,TB_LIST,TEST)
define gate_run
	[[ -f $(2) ]] || { echo "gate: no netlist $(2), run synthesis first" >&2; exit 1; }
	mkdir -p $(B)/gate
	{ echo +define+ZQ_NETLIST; scripts/flist.sh $(3) | awk '!/\/rtl\/zq_[a-z0-9_]+\.sv$$/ || /_pkg\.sv$$/'; \
	  printf '%s\n' $(abspath $(GATE_CELLS) $(2)); } > $(B)/gate/$(1)_test.f
	{ scripts/flist.sh $(3) | grep -E '/rtl/zq_[a-z0-9_]*pkg\.sv$$'; scripts/flist.sh $(MACROS_F); \
	  printf '%s\n' $(abspath $(GATE_CELLS) $(2) dv/gate/tb_gate_reset.sv dv/gate/tb_gate_$(1)_reset.sv); } > $(B)/gate/$(1)_reset.f
	line=$$(awk '$$1 == "$(4)" { $$1 = "gate_$(4)"; $$2 = "$(B)/gate/$(1)_test.f"; print }' dv/tests/tests.list); \
	[[ -n $$line ]] || { echo "gate: no test $(4) in the test list" >&2; exit 1; }; \
	status=0; for run in "$$line" "gate_$(1)_reset $(B)/gate/$(1)_reset.f tb_gate_$(1)_reset 1"; do \
	  name=$${run%% *}; \
	  SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS) $(GATE_SIM_FLAGS)" TEST_TIMEOUT=$(GATE_TIMEOUT) $(SIM_TEST) "$$run"; \
	  printf '%-28s %s\n' $$name "$$(cat build/test/$$name/result)"; \
	  [[ $$(cat build/test/$$name/result) == PASS ]] || status=1; \
	done; exit $$status
endef

gate: gate-iq gate-adc

gate-iq: $(B)/macros.txt
	$(call gate_run,iq,$(SYN_DIR)/$(TOP).v,dv/tb/tb.f,top_smoke)

gate-adc: $(B)/macros.txt
	$(call gate_run,adc,$(B)/synth_adc/$(ADC_TOP).v,dv/tb_adc/tb_adc.f,adc_smoke)

# tests
PYTHON ?= $(firstword $(wildcard $(B)/venv/bin/python) python3)

test-model:
	dv/model/test/run_model_tests.sh $(B)/model-test $(PYTHON)

test: test-model
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SIM_TEST=$(SIM_TEST) JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) \
	  PYTHON=$(PYTHON) dv/tests/run_tests.sh $(TESTS)

# accuracy of the ADC build at the requirements' size, outside CI
ACCURACY_ADC_LIST := dv/tests/accuracy_adc.list
ACCURACY_TIMEOUT ?= 14400

accuracy-adc:
	sed -e 's/#.*//' -e '/^[[:space:]]*$$/d' $(ACCURACY_ADC_LIST) | SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" \
	  TEST_TIMEOUT=$(ACCURACY_TIMEOUT) xargs -d '\n' -n 1 -P $(JOBS) $(SIM_TEST)
	dv/tests/accuracy_report.sh $(ACCURACY_ADC_LIST) 100000

# coverage
# Each testbench is built once and runs all its test lines. coverage-ci runs the CI list with
# the same thresholds, and shares its benches with coverage.
coverage:
	COV_OPT=$(COV_OPT) COV_OPT_BENCHES='$(COV_OPT_BENCHES)' COV_SIM_OPTIONS='$(COV_SIM_OPTIONS)' \
	  JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON) dv/tests/run_coverage.sh $(COV_DIR) $(COV_TESTS)

coverage-ci: $(COV_CI_LIST)
	COV_OPT=$(COV_OPT) COV_OPT_BENCHES='$(COV_OPT_BENCHES)' COV_SIM_OPTIONS='$(COV_SIM_OPTIONS)' \
	  JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON) COV_BENCH_DIR=$(COV_DIR)/bench dv/tests/run_coverage.sh $(COV_CI_DIR) \
	  $$(sed -e 's/#.*//' $(COV_CI_LIST))

# proofs and their cover tasks, in CI; a task fails unless sby ends in PASS with every cover reached
FORMAL_PROOFS = \
  dv/formal/zq_queue.sby:order \
  dv/formal/zq_queue.sby:order_reach \
  dv/formal/zq_queue.sby:frame \
  dv/formal/zq_queue.sby:cover \
  dv/formal/zq_swap.sby:iq \
  dv/formal/zq_swap.sby:adc \
  dv/formal/zq_swap.sby:cover_iq \
  dv/formal/zq_swap.sby:cover_adc \
  dv/formal/zq_round_buffer.sby:slots \
  dv/formal/zq_round_buffer.sby:writes \
  dv/formal/zq_round_buffer.sby:arrivals \
  dv/formal/zq_round_buffer.sby:abandoned \
  dv/formal/zq_round_buffer.sby:cover \
  dv/formal/zq_round_buffer.sby:iq \
  dv/formal/zq_round_buffer.sby:iq_kept \
  dv/formal/zq_round_buffer.sby:iq_cover

# proofs too slow for CI
FORMAL_LONG_PROOFS = \
  dv/formal/zq_queue.sby:frame_pdr \
  dv/formal/zq_round_buffer.sby:writes_long \
  dv/formal/zq_round_buffer.sby:arrivals_long \
  dv/formal/zq_round_buffer.sby:abandoned_long \
  dv/formal/zq_round_buffer.sby:iq_kept_long

FORMAL_TIMEOUT ?= 900

define formal_run
	mkdir -p $(B)/formal
	status=0; for proof in $(1); do \
	  file=$${proof%%:*}; task=$${proof##*:}; name=$$(basename $$file .sby)_$$task; log=$(B)/formal/$$name.log; \
	  result=PASS; timeout $(FORMAL_TIMEOUT) sby -f -d $(B)/formal/$$name $$file $$task > $$log 2>&1 || result=FAIL; \
	  grep -q 'DONE (PASS' $$log || result=FAIL; \
	  ! grep -q 'Unreached cover' $$log || result=FAIL; \
	  [ $$result = PASS ] || status=1; \
	  printf '%-24s %s  %s\n' $$name $$result "$$(grep -o 'Elapsed clock time.*' $$log | tail -1)"; \
	done; exit $$status
endef

formal:
	$(call formal_run,$(FORMAL_PROOFS))

formal-long:
	$(call formal_run,$(FORMAL_LONG_PROOFS))

# seed sweep of the random top-level tests, outside CI
SWEEP_SEEDS ?= 40
SWEEP_FIRST ?= 1
SWEEP_SIMULATORS ?= sim verilator
SWEEP_TESTS ?=
sweep:
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SIM_TEST=$(SIM_TEST) COV_DIR=$(COV_DIR) COV_OPT=$(COV_OPT) \
	  COV_OPT_BENCHES='$(COV_OPT_BENCHES)' COV_SIM_OPTIONS='$(COV_SIM_OPTIONS)' SWEEP_SEEDS=$(SWEEP_SEEDS) SWEEP_FIRST=$(SWEEP_FIRST) \
	  SWEEP_SIMULATORS="$(SWEEP_SIMULATORS)" \
	  JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON) dv/tests/sweep.sh $(SWEEP_TESTS)

clean:
	rm -rf $(B)
