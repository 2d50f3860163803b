PNR_SETTINGS_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME     = ia_llc_pnr_top
export DESIGN_NICKNAME = ia_llc_pnr
export PLATFORM        = asap7

export SDC_FILE = $(PNR_SETTINGS_DIR)../ia_llc.sdc

# The units that synthesis keeps stay modules of their own in the layout, so
# that the routed netlist can be proved equal to the RTL one unit at a time.
export OPENROAD_HIERARCHICAL = 1

# MACROS
# Data and tag arrays, the data array write entries, the memory interface
# buffers, the reorder buffers and read burst queues of the eight client
# ports, and the event counter banks of the configuration unit.
PNR_MACROS = fakeram7_256x256 \
             fakeram7_256x32 \
             fakeram7_256x34 \
             fakeram7_64x256 \
             fakeram7_64x25 \
             fakeram7_64x21 \
             fakeram_64x20 \
             fakeram7_64x28
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
# Every macro has all its pins on one edge on M4 and blocks M1 to M4, so
# the wires of a macro leave through the passage beside that edge or over
# its neighbours on M5 to M7. With 2 um halos the passages were too narrow
# and global routing overflowed. 6 um leaves room for the pins' wires.
export MACRO_PLACE_HALO = 6 6

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
# The 234 macros take about 210,000 um2, and the standard cells about
# 60,000 um2. fe_macros.tcl places the front end's 104 macros in a column of
# one tile per client port between x = 600 and 783 um, and the macro placer
# packs the slice's 110 macros and the configuration unit's 20 into the
# left 555 um, 40 um clear of the column. The pins take the right edge and the
# ends of the top and bottom edges beside the column. With all the macros
# left to the placer, the reorder banks of several ports packed together
# and shared the passages beside their pin edges, and global routing
# overflowed there. The die is 20 um taller than the column needs, because
# the wires from the top edge's pins to the crossbar cross above the last
# tile, and at 760 um that strip came out 3% short of tracks after the
# repair of timing.
export DIE_AREA      = 0 0 860 780
export CORE_AREA     = 5 5 855 775
export PLACE_DENSITY = 0.60
export MACRO_PLACEMENT_TCL = $(PNR_SETTINGS_DIR)fe_macros.tcl
export RTLMP_FENCE_LX = 5
export RTLMP_FENCE_LY = 5
export RTLMP_FENCE_UX = 560
export RTLMP_FENCE_UY = 755
export PLACE_PINS_ARGS = -exclude left:* -exclude top:0-590 -exclude bottom:0-590

# RESET TIMING AND KEPT MODULES
# The reset tree is built by the first repair after global placement, so the
# stages before it time data pins only. From the clock tree on, recovery and
# removal are timed again and repaired. Before the floorplan removes dead
# logic, floorplan_pre.tcl also keeps the drivers of kept modules' unread
# inputs.
export PRE_FLOORPLAN_TCL    = $(PNR_SETTINGS_DIR)floorplan_pre.tcl
export PRE_GLOBAL_PLACE_TCL = $(PNR_SETTINGS_DIR)data_pins_only.tcl
export PRE_CTS_TCL          = $(PNR_SETTINGS_DIR)cts_pre.tcl

# REPAIRS
# Timing is repaired after the clock tree and again after global routing.
export SKIP_CTS_REPAIR_TIMING  = 0
export SKIP_INCREMENTAL_REPAIR = 0
