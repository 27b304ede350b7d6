FLOW_HOME ?= /opt/orfs/flow
ASAP7 ?= $(FLOW_HOME)/platforms/asap7
NPROC := $(shell nproc)

# simulator
SIM := poppy
# A run ends at its 100th error, so that a fault that fires an assertion on every cycle is
# reported in seconds instead of at the wall-clock limit.
SIM_FLAGS ?= --threads 1 --stop-after-errors 100
SIM_TEST := tools/sim_test.sh
# netlists run with the cell models' timing paths and checks off
GATE_SIM_FLAGS := -nospecify

# elaboration check
ELAB := gatesyn
# $(call elab_cmd,TOP,FILE_LIST)
elab_cmd = $(ELAB) lint --top $(1) --rules chip --no-latches \
  $(foreach m,$(MACRO_NAMES),--blackbox $m) $(foreach f,$(MACRO_FILES),--ours $f) -f $(2)
ELAB_CMD = $(call elab_cmd,$(TOP),$(IQ_F))

# synthesis
SYNTH := gatesyn
SYNTH_LIBS = $(addprefix $(ASAP7)/lib/NLDM/,asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz) \
  $(foreach m,$(MACRO_NAMES),$(ASAP7)/lib/NLDM/$m.lib)
SYNTH_LEFS = $(ASAP7)/lef/asap7_tech_1x_201209.lef $(ASAP7)/lef/asap7sc7p5t_28_R_1x_220121a.lef \
  $(foreach m,$(MACRO_NAMES),$(ASAP7)/lef/$m.lef)
SYNTH_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*
SYNTH_CMD = $(SYNTH) tools/synth.tcl top $(TOP) reset $(RESET) sdc $(SDC) files $(SYN_DIR)/files.f out $(SYN_DIR) \
  libs "$(SYNTH_LIBS)" lefs "$(SYNTH_LEFS)" dont_use "$(SYNTH_DONT_USE)" rc $(ASAP7)/setRC.tcl threads $(NPROC) \
  params "$(TOP_PARAMS)" blackboxes "$(BLACKBOXES)" keep "$(KEEP_MODULES)"

SYNTH_SUMMARY := grep -e FLOW-040 -e '^worst slack'

# equivalence
# $(call equiv_rtl,OUT,TOP,NETLIST_DIR,FILE_LIST): synthesized netlist against the RTL
# $(call equiv_netlist,OUT,TOP,GOLDEN,CANDIDATE): one netlist against another
# $(call equiv_module,OUT,MODULE,NETLIST,FILE_LIST): a module kept whole in a netlist against its RTL
EQCHECK := eqcheck
EQ_ENV = EQ_CHECK=$(EQCHECK) EQ_THREADS=$(NPROC)
equiv_rtl = EQ_REF="$(SYNTH) ref" $(EQ_ENV) EQ_PARAMS="$(TOP_PARAMS)" EQ_BOXES="$(BLACKBOXES)" EQ_KEEP="$(KEEP_MODULES)" \
  tools/equiv.sh rtl $(1) $(2) $(CLOCK) $(3) $(4) $(SYNTH_LIBS)
equiv_netlist = $(EQ_ENV) tools/equiv.sh netlist $(1) $(2) $(CLOCK) $(3) $(4) $(SYNTH_LIBS)
equiv_module = EQ_REF="$(SYNTH) ref" $(EQ_ENV) tools/equiv.sh module $(1) $(2) $(CLOCK) $(3) $(4) $(SYNTH_LIBS)

# place and route: the ORFS flow on laypnr, one unit at a time from its own netlist
PNR := laypnr
PNR_NETLIST = $(PNR_WORK)/synth/$(PNR_UNIT).v
PNR_MACROS = $(foreach m,$(MACRO_NAMES),$(if $(shell grep -lw $m $(PNR_NETLIST)),$m))

# Long steps end early at the deadline and the run stops with the design
# written, and the timeout is the hard stop behind it.
PNR_LIMIT_S ?= 2400
PNR_DEADLINE_S ?= 2220
PNR_CMD = timeout $(PNR_LIMIT_S) $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/pnr_config.mk) \
  OPENROAD_EXE=$(shell command -v $(PNR)) OR_ARGS="-deadline $$(( $$(date +%s) + $(PNR_DEADLINE_S) ))" \
  WORK_HOME=$(abspath $(PNR_WORK)) PNR_TOP=$(PNR_UNIT) PNR_NETLIST=$(abspath $(PNR_NETLIST)) PNR_SDC=$(abspath $(SDC)) \
  PNR_MACRO_LEFS="$(foreach m,$(PNR_MACROS),$(ASAP7)/lef/$m.lef)" \
  PNR_MACRO_LIBS="$(foreach m,$(PNR_MACROS),$(ASAP7)/lib/NLDM/$m.lib)"

# coverage: the random start word of dv/tests/tests.list (start=random:SEED:MODULE) as Verilator
# takes it. Its random start covers every 4-state variable without an initializer, the testbench's
# too, and its seed is the test's seed.
COV_SIM_OPTIONS := s/start=random:[0-9]+:[^ ]+/+verilator+rand+reset+2/g
