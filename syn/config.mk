# ============================================================================
# config.mk : OpenROAD-flow-scripts settings for ASAP7 layouts
# ============================================================================
# DESIGN_NAME and the netlist (SYNTH_NETLIST_FILES) are given on the command
# line, so one file serves every unit.

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
export PLATFORM         = asap7
export DESIGN_NAME     ?= etm_deq
export DESIGN_NICKNAME ?= $(DESIGN_NAME)
export SDC_FILE         = $(abspath $(SYN_DIR)etm.sdc)

# ----------------------------------------------------------------------------
# Corners and macros
# ----------------------------------------------------------------------------
export CORNER           = WC
export CORNERS          = WC BC
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The register-file macros come as abstracts with no GDS
export GDS_ALLOW_EMPTY  = fake.*
# The 212 pins of a register file sit at a 0.144 um pitch on its M4 left
# edge and can only be entered along M4, because a via on a pin comes too
# close to the wide M4 obstruction beside it. A 2 um halo left no room for
# that escape between facing pin edges, so the halo is 6 um left and right.
export MACRO_PLACE_HALO = 6 2

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY    ?= 0.60

# The scheduler's clock and reset pins sit at the die centre, where the
# clock tree is shallowest. From a pin on the top edge its latency was 483
# to 527 ps, most of the 600 ps that a registered output has. Its global
# placement times the outputs with that latency, or their registers were
# left up to 164 um from their pins.
ifeq ($(DESIGN_NAME),etm_sch)
export IO_CONSTRAINTS       = $(abspath $(SYN_DIR)centre_pins.tcl)
export PRE_GLOBAL_PLACE_TCL = $(abspath $(SYN_DIR)place_outputs.tcl)
endif

# Only inputs get a port buffer. The output budgets end at the port, and a
# buffer there cost about 40 ps on the store's fetch outputs.
export BUFFER_PORTS_ARGS = -inputs

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(abspath $(SYN_DIR)final_checks.tcl)
