# Flow configuration for ASAP7

SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export DESIGN_NAME = $(SYN_TOP)
export DESIGN_NICKNAME = $(SYN_TOP)
export PLATFORM = asap7

# Read the design through slang
export VERILOG_FILES = $(strip $(file < $(SYN_FILE_LIST)))
export SDC_FILE = $(SYN_HOME)/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Set the top's parameters, given as name value pairs
SYN_PARAMS ?=
export VERILOG_TOP_PARAMS = $(SYN_PARAMS)

# Map each large module on its own
# The mapper's run time grows faster than the logic, and the flat tile did not
# finish in hours, so modules over the platform's size threshold keep their
# hierarchy through mapping.
export SYNTH_HIERARCHICAL = 1
export VERILOG_DEFINES = -D WREN_ASAP7

# Add the L2 way macros
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Time at the slow and fast corners
# The macros have one Liberty view, which is read at both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Map adders through ABC, not to the full-adder cells
export ADDER_MAP_FILE =

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# Skip the floorplan's timing repair
# Before placement the reset net has no buffer tree and misses the clock by
# tens of nanoseconds, so the floorplan's repair only removes the mapper's
# buffers, and timing is repaired after placement.
export REMOVE_ABC_BUFFERS = 1

# Repair hold with a small margin, so the routed design keeps positive slack
export HOLD_SLACK_MARGIN = 20

# Raise the hold buffer budget of the repairs after clock tree synthesis and global routing
export PRE_CTS_TCL = $(SYN_HOME)/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SYN_HOME)/hold_repair.tcl
