# Unit layout settings for the ASAP7 flow
#
# The caller sets UNIT (the module) and UNIT_NETLIST (its synthesized
# netlist). The constraints of each unit are in syn/<unit>.sdc.

SYN_DIR := $(dir $(lastword $(MAKEFILE_LIST)))

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

# Synthesized netlist in place of the RTL
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export VERILOG_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(SYN_DIR)$(UNIT).sdc

# The flow reads a copy of the constraints, so name the folder of the shared
# port budgets that they load
export UNIT_SDC_DIR = $(abspath $(SYN_DIR))

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.65

# Macros, none in these units today
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Per-corner slacks and routing figures for the report checker
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff_report.tcl
