export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

# MACROS
export ADDITIONAL_LEFS = $(PNR_MACRO_LEFS)
export ADDITIONAL_LIBS = $(PNR_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
# Every signal pin of the register file macros is on M4 along one long edge.
# Macros are kept 6 um apart sideways to leave room for those pins, and the
# core is made larger to hold them.
ifneq ($(strip $(PNR_MACRO_LEFS)),)
export MACRO_PLACE_HALO ?= 6 2
export CORE_UTILIZATION ?= 30
else
export CORE_UTILIZATION ?= 40
endif
export PLACE_DENSITY ?= 0.6

# The small units have wide record ports, and with pins on every second track
# the trigger select needed a perimeter a quarter larger than its cells give.
# Pins take every track instead.
export PLACE_PINS_ARGS ?= -min_distance 1 -min_distance_in_tracks

export POST_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))pnr_macro_pins.tcl

# REPAIR
export POST_FLOORPLAN_TCL = $(dir $(DESIGN_CONFIG))pnr_floorplan.tcl

# Repairs aim past zero because the figures after detailed route come from
# extraction, not from the global route estimate they were repaired on.
export SETUP_SLACK_MARGIN ?= 20
export HOLD_SLACK_MARGIN ?= 15
export POST_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr_post_cts.tcl

# SIGN-OFF REPORT
# The report also traces the write pins of the macros that keep their contents
# through reset, the kernel tap SRAMs, to their flops.
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))pnr_signoff.tcl
export RETAINED_MACROS ?= *u_taps.*

export NUM_CORES ?= $(shell nproc)
