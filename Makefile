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
PNR_F = $(if $(filter $(PNR_UNIT),$(PNR_REDUCED_UNITS)),syn/$(PNR_UNIT).f,$(if $(filter $(PNR_UNIT),$(PNR_ADC_UNITS)),$(ADC_F),$(IQ_F)))

# coverage: every testbench of dv/tests/tests.list in Verilator
COV_DIR := $(B)/coverage
COV_CI_DIR := $(B)/coverage_ci
COV_CI_LIST := dv/tests/coverage_ci.list
COV_TESTS ?=
COV_OPT ?= -O1

MACRO_NAMES = $(shell cut -d' ' -f1 $(B)/macros.txt)
MACRO_FILES = $(shell cut -d' ' -f2 $(B)/macros.txt)


.PHONY: test-model
.PHONY: all lint lint-verilator lint-slang format-check elab synth synth-fe synth-adc equiv pnr pnr-unit pnr-flow pnr-equiv gate gate-iq gate-adc test accuracy-adc coverage coverage-ci formal sweep clean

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

# equivalence of the synthesized netlist to the RTL
equiv: $(IQ_F) $(B)/macros.txt
	$(EQUIV_CMD)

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
	$(MAKE) --no-print-directory synth TOP=$(PNR_UNIT) IQ_F=$(PNR_F) SYN_DIR=$(PNR_WORK)/synth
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

# equivalence of the routed netlist to the RTL
pnr-equiv:
	rm -rf $(PNR_WORK)/routed && mkdir -p $(PNR_WORK)/routed
	cp $(PNR_WORK)/results/asap7/$(PNR_UNIT)/base/6_final.v $(PNR_WORK)/routed/$(PNR_UNIT).v
	cp -r $(PNR_WORK)/synth/stages $(PNR_WORK)/routed/stages
	status=0; $(PNR_EQUIV_CMD) > $(PNR_WORK)/equiv.log 2>&1 || status=$$?; \
	result=proved; [[ $$status -eq 0 ]] || result="not proved (exit $$status)"; \
	printf '%-22s %s\n' equivalence "$$result" | tee -a $(PNR_WORK)/summary.txt; exit $$status

# gate level: one top-level test and a reset from unknown values on each
# build's synthesized netlist, with the platform's cell models
GATE_CELLS = $(wildcard $(ASAP7)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) $(ASAP7)/verilog/stdcell/empty.v
GATE_TIMEOUT ?= 7200

# $(call gate_run,BUILD,NETLIST,TB_LIST,TEST)
define gate_run
	[[ -f $(2) ]] || { echo "gate: no netlist $(2), run synthesis first" >&2; exit 1; }
	mkdir -p $(B)/gate
	{ scripts/flist.sh $(3) | awk '!/\/rtl\/zq_[a-z0-9_]+\.sv$$/ || /_pkg\.sv$$/'; \
	  printf '%s\n' $(abspath $(GATE_CELLS) $(2)); } > $(B)/gate/$(1)_test.f
	{ scripts/flist.sh $(3) | grep -E '/rtl/zq_[a-z0-9_]*pkg\.sv$$'; scripts/flist.sh $(MACROS_F); \
	  printf '%s\n' $(abspath $(GATE_CELLS) $(2) dv/gate/tb_gate_$(1)_reset.sv); } > $(B)/gate/$(1)_reset.f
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
# Each testbench is built once and runs all its test lines. COV_OPT is the level of the C++;
# the verification notes give the measurements behind it. coverage-ci runs the CI list with
# the same thresholds, and shares its benches with coverage.
coverage:
	COV_OPT=$(COV_OPT) COV_SIM_OPTIONS='$(COV_SIM_OPTIONS)' JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) \
	  PYTHON=$(PYTHON) dv/tests/run_coverage.sh $(COV_DIR) $(COV_TESTS)

coverage-ci: $(COV_CI_LIST)
	COV_OPT=$(COV_OPT) COV_SIM_OPTIONS='$(COV_SIM_OPTIONS)' JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) \
	  PYTHON=$(PYTHON) COV_BENCH_DIR=$(COV_DIR)/bench dv/tests/run_coverage.sh $(COV_CI_DIR) \
	  $$(sed -e 's/#.*//' $(COV_CI_LIST))

# proofs of the round queue and frame emitter, and of the swap in both builds
FORMAL_PROOFS = dv/formal/zq_queue.sby:order dv/formal/zq_queue.sby:frame dv/formal/zq_swap.sby:iq \
  dv/formal/zq_swap.sby:adc

formal:
	mkdir -p $(B)/formal
	status=0; for proof in $(FORMAL_PROOFS); do \
	  file=$${proof%%:*}; task=$${proof##*:}; name=$$(basename $$file .sby)_$$task; \
	  result=PASS; sby -f -d $(B)/formal/$$name $$file $$task > $(B)/formal/$$name.log 2>&1 || result=FAIL; \
	  [ $$result = PASS ] || status=1; \
	  printf '%-16s %s  %s\n' $$name $$result "$$(grep -o 'Elapsed clock time.*' $(B)/formal/$$name.log | tail -1)"; \
	done; exit $$status

# seed sweep of the random top-level tests, outside CI
SWEEP_SEEDS ?= 40
SWEEP_FIRST ?= 1
SWEEP_SIMULATORS ?= sim verilator
SWEEP_TESTS ?=
sweep:
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SIM_TEST=$(SIM_TEST) COV_DIR=$(COV_DIR) COV_OPT=$(COV_OPT) \
	  COV_SIM_OPTIONS='$(COV_SIM_OPTIONS)' SWEEP_SEEDS=$(SWEEP_SEEDS) SWEEP_FIRST=$(SWEEP_FIRST) \
	  SWEEP_SIMULATORS="$(SWEEP_SIMULATORS)" \
	  JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON) dv/tests/sweep.sh $(SWEEP_TESTS)

clean:
	rm -rf $(B)
