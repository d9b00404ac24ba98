# Layout settings of the reduced build

# The caller names the top and the synthesized netlist
PNR_TOP ?= hn_top
ifeq ($(strip $(PNR_NETLIST)),)
  $(error PNR_NETLIST must name the synthesized netlist)
endif
HN_SYN_DIR := $(abspath $(dir $(DESIGN_CONFIG)))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_TOP)_2x2

# Take the netlist of the project's synthesis step; the flow synthesizes nothing
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export VERILOG_FILES = $(PNR_NETLIST)
export SDC_FILE = $(HN_SYN_DIR)/hn_top.sdc

# Macros, with their libraries after the standard cells
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(HN_SYN_DIR)/post_macro_place.tcl

# The command processor has more ports (11,878 pins, the configuration of every unit) than the
# edge of its die holds at every second track, so its pins take every track
ifeq ($(PNR_TOP),hn_cmd)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif

# Leave reset recovery and removal untimed in the floorplan and macro placement only, and time
# them from placement on, so that repair after placement, the clock tree and routing sees them
export PRE_FLOORPLAN_TCL = $(HN_SYN_DIR)/pre_place.tcl
export POST_FLOORPLAN_TCL = $(HN_SYN_DIR)/post_floorplan.tcl
export PRE_MACRO_PLACE_TCL = $(HN_SYN_DIR)/pre_place.tcl
