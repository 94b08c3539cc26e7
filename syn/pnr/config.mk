# layout of one unit or build on ASAP7, set up by the caller's PNR_* variables

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_NAME)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_ROOT)/syn/pnr/ust_pnr.sdc
# the clock uncertainty of the built tree, written into every later stage's constraints
export PRE_CTS_TCL = $(PNR_ROOT)/syn/pnr/clock_tree.tcl
export PNR_LATENCY_MIN PNR_LATENCY_MAX

# RAM macros that the wrappers can instantiate
PNR_MACROS = $(basename $(shell cat $(PNR_ROOT)/rtl/ram/sim/sim.f))
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# repair at the slow corner, sign off at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= $(PNR_UTILIZATION)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= $(PNR_DENSITY)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export HOLD_SLACK_MARGIN ?= 20
export NUM_CORES ?= 4
