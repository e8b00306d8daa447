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

# Floorplan. The buffer manager takes a fixed outline from its macro rows
# below, and every other unit is sized from its cells.
ifneq ($(UNIT),bw_buffer_mgr)
export CORE_UTILIZATION ?= 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
endif
export PLACE_DENSITY ?= 0.65

# Macros
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# The page banks and the chain descriptor RAM of the buffer manager map to the
# platform's RAM macros, and the link receiver's buffer to one register file.
# No other unit holds a macro.
ifeq ($(UNIT),bw_link_rx)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib

# The register file on the right edge of the core, on the track grid that
# keeps the router's vias off its power stripes. The automatic placement put
# it 16 um inside the right edge with a halo on its pin side only, and its
# pins off that grid left 76 router DRC violations.
export MACRO_PLACEMENT_TCL = $(abspath $(SYN_DIR))/bw_link_rx_macros.tcl
endif

ifeq ($(UNIT),bw_buffer_mgr)
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
	$(PLATFORM_DIR)/lef/fakeram7_256x32.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
	$(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib

# Two rows of 32 page macros with a 174 um band between them, on the row and
# site grid. Each row is split into two banks with a 240 um gap in the middle,
# so the band's arbiters, free lists and lane multiplexers reach the pins
# through the gaps without crossing a bank. The automatic macro placement
# spreads every bank over the whole die, which puts the data decode a die
# width away from its macros. A 116 um band and 200 um gaps, with the bottom
# row not flipped, did not route.
export DIE_AREA = 0 0 1274.778 515.7
export CORE_AREA = 2.052 2.16 1272.726 513.54
export MACRO_PLACEMENT_TCL = $(abspath $(SYN_DIR))/bw_buffer_mgr_macros.tcl

# Spread the band's logic, which fills only a few percent of the core, so
# that the bank and lane buses keep room between its clusters
export PLACE_DENSITY = 0.45

# Pins in the two gaps, on the top and bottom edges. A gap's edge holds
# about 4,500 pin slots on M5 and M7 and the unit has about 3,300 pins.
export PRE_IO_PLACEMENT_TCL = $(abspath $(SYN_DIR))/bw_buffer_mgr_pins.tcl
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7

# Each bank's reset stage inside its bank, the ready queue head next to page
# assembly's pins and the ECC event flops next to the monitor's ECC pins, set
# after global placement for detailed placement to legalize
export POST_GLOBAL_PLACE_TCL = $(abspath $(SYN_DIR))/bw_buffer_mgr_place.tcl
endif

# The watermark's forecast and the matcher's event valid both decide the slice
# table's record load in one cycle, so their pins are kept in one group
ifeq ($(UNIT),bw_slice_table)
export PRE_IO_PLACEMENT_TCL = $(abspath $(SYN_DIR))/bw_slice_table_pins.tcl
endif

# Clock tree. Repair waits for global routing, because the unit's flops reach
# the top's insertion delay only once the tree hook has measured the tree.
export POST_CTS_TCL = $(abspath $(SYN_DIR))/clock_tree_latency.tcl
export SKIP_CTS_REPAIR_TIMING = 1

# Routed tree. Before the final report the top's clocks are moved to where
# the routed tree puts the unit's flops, and hold is repaired again.
export PRE_FINAL_REPORT_TCL = $(abspath $(SYN_DIR))/routed_clock_latency.tcl

# Per-corner slacks and routing figures for the report checker
export POST_FINAL_REPORT_TCL = $(SYN_DIR)signoff_report.tcl
