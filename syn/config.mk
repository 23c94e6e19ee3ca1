# Layout settings

# The make target passes the unit, its netlist and the output folder:
#   DESIGN_NAME, NETLIST (gate netlist of synthesis), LAYOUT_SDC
export PLATFORM = asap7
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SYNTH_NETLIST_FILES = $(NETLIST)
export SDC_FILE = $(LAYOUT_SDC)

# Slow and fast corners
# The register-file macro has one library, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Floorplan
export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# Pins
# The BMU has about 5,600 pins, more than a die of its size holds at every second track.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Timing repair
# Hold is padded a little past zero, because the fast corner is timed again after extraction.
export HOLD_SLACK_MARGIN ?= 5
export SETUP_SLACK_MARGIN ?= 0
export TNS_END_PERCENT = 100

# Hold buffers of inputs that drive macros
# An input that goes straight to a write pin of a macro needs a hold buffer of its own, and a
# small block with many of them needs more buffers than hold repair adds by default.
# HOLD_BUFFER_PERCENT raises that limit for a second hold repair after the clock tree.
ifneq ($(strip $(HOLD_BUFFER_PERCENT)),)
export HOLD_BUFFER_PERCENT
export POST_CTS_TCL = $(LAYOUT_SETTINGS)/hold_repair.tcl
endif

# Parts and the layouts that place them
# A part keeps to M5 and has its supply pins there, so that the layout around it can route and
# strap over it on M6 and M7. PART_LEFS, PART_WC_LIBS, PART_BC_LIBS and PART_GDS list the
# abstracts and the GDS of the parts that a layout places as macros.
ifeq ($(LAYOUT_ROLE),part)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
export MAX_ROUTING_LAYER = M5
endif
ifneq ($(strip $(PART_LEFS)),)
export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCKS_grid_strategy.tcl
export ADDITIONAL_LEFS += $(PART_LEFS)
export ADDITIONAL_GDS = $(PART_GDS)
export WC_LIB_FILES += $(PART_WC_LIBS)
export BC_LIB_FILES += $(PART_BC_LIBS)
endif

# Summary for the layout check
export POST_FINAL_REPORT_TCL = $(LAYOUT_SETTINGS)/layout_summary.tcl
