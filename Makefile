SHELL := bash
.SHELLFLAGS := -euo pipefail -c
.DELETE_ON_ERROR:

include tools/tools.mk
include dv/mutants/mutants.mk

TOP := zq_iq_top
CLOCK := clk_i
RESET := rst_ni
IQ_F := rtl/zq_iq.f
MACROS_F := rtl/zq_macros_sim.f
SDC := syn/zq_iq.sdc
VLT := tools/lint_macros.vlt $(wildcard rtl/lint_waivers.vlt)
SLANG_WAIVERS := $(wildcard rtl/lint_waivers.slang)
B := build
SYN_DIR := $(B)/synth
JOBS ?= $(NPROC)
TEST_TIMEOUT ?= 900
PNR_TARGET ?= finish

# coverage: the top-level testbench in Verilator
COV_F ?= dv/tb/tb.f
COV_TOP ?= tb
COV_C ?= $(wildcard dv/model/*.c)
COV_ARGS ?=

MACRO_NAMES = $(shell cut -d' ' -f1 $(B)/macros.txt)
MACRO_FILES = $(shell cut -d' ' -f2 $(B)/macros.txt)


.PHONY: test-model
.PHONY: all lint lint-verilator lint-slang format-check elab synth equiv pnr test coverage clean

all: lint elab test

$(B)/macros.txt: $(MACROS_F) $(wildcard rtl/macros/*)
	mkdir -p $(@D)
	tools/macros.sh $(MACROS_F) > $@

# lint
lint: lint-verilator lint-slang

lint-verilator: $(IQ_F) $(MACROS_F)
	verilator --lint-only -Wall --top-module $(TOP) $(VLT) -f $(MACROS_F) -f $(IQ_F)

lint-slang: $(IQ_F) $(MACROS_F)
	slang --top $(TOP) -q -Werror --suppress-warnings 'rtl/macros/*' \
	  $(addprefix -f ,$(SLANG_WAIVERS)) -f $(MACROS_F) -f $(IQ_F)

format-check:
	files=$$(ls rtl/*.sv) && verible-verilog-format --verify --inplace $$files

# elaboration check
elab: $(IQ_F) $(B)/macros.txt
	$(ELAB_CMD)

# synthesis
synth: $(IQ_F) $(SDC) $(B)/macros.txt
	rm -rf $(SYN_DIR) && mkdir -p $(SYN_DIR)
	for f in $(SYNTH_LIBS) $(SYNTH_LEFS); do [[ -f $$f ]] || { echo "synth: missing $$f" >&2; exit 1; }; done
	tools/flist.sh $(IQ_F) > $(SYN_DIR)/files.f
	$(SYNTH_CMD) 2>&1 | tee $(SYN_DIR)/synth.log
	$(SYNTH_SUMMARY) $(SYN_DIR)/synth.log

# equivalence of the synthesized netlist to the RTL
equiv: $(IQ_F) $(B)/macros.txt
	$(EQUIV_CMD)

# place and route of the synthesized netlist
pnr: $(B)/macros.txt
	[[ -f $(SYN_DIR)/$(TOP).v ]] || { echo "pnr: no netlist in $(SYN_DIR) (run make synth)" >&2; exit 1; }
	command -v $(PNR) > /dev/null || { echo "pnr: $(PNR) not found" >&2; exit 1; }
	$(PNR_CMD) $(PNR_TARGET)
	grep -E '^(worst slack|tns)' $(PNR_DIR)/reports/asap7/$(TOP)/base/6_finish.rpt

# tests
PYTHON ?= $(firstword $(wildcard $(B)/venv/bin/python) python3)

test-model:
	dv/model/test/run_model_tests.sh $(B)/model-test $(PYTHON)

test: test-model
	SIM="$(SIM)" SIM_FLAGS="$(SIM_FLAGS)" SIM_TEST=$(SIM_TEST) JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) \
	  PYTHON=$(PYTHON) dv/tests/run_tests.sh $(TESTS)

# coverage
coverage: $(COV_F)
	rm -rf $(B)/coverage && mkdir -p $(B)/coverage
	tools/flist.sh $(COV_F) > $(B)/coverage/files.f
	verilator --binary --timing --coverage -Wno-fatal -Wno-lint -Wno-style -j $(NPROC) \
	  --top-module $(COV_TOP) -Mdir $(B)/coverage/obj -o sim tools/coverage.vlt -f $(B)/coverage/files.f $(abspath $(COV_C))
	cd $(B)/coverage && obj/sim $(COV_ARGS) +verilator+seed+1
	verilator_coverage --annotate $(B)/coverage/annotated $(B)/coverage/coverage.dat | tee $(B)/coverage/summary.txt

clean:
	rm -rf $(B)
