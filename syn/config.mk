# Layout of one unit or build on ASAP7 with OpenROAD-flow-scripts

export PLATFORM        = asap7
export DESIGN_NAME    ?= cpg_fe
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# Sources and constraints, found from this file's folder
export VERILOG_FILES        = $(sort $(wildcard $(dir $(DESIGN_CONFIG))../rtl/cpg_*.v))
export VERILOG_INCLUDE_DIRS = $(dir $(DESIGN_CONFIG))../rtl
export SDC_FILE             = $(dir $(DESIGN_CONFIG))cpg.sdc

# The netlist of our own synthesis run. A unit top sits in build/syn/units and
# a build in build/syn/top.
export SYNTH_NETLIST_FILES ?= $(abspath $(dir $(DESIGN_CONFIG))../build/syn/units/$(DESIGN_NAME)/netlist.v)

# Arrays above 4,096 bits become fakeram macros, which are not mapped yet
export SYNTH_MEMORY_MAX_BITS = 4096
export MACRO_PLACE_HALO      = 2 2
export GDS_ALLOW_EMPTY       = fake.*

# Slow corner for the flow, fast corner for hold
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export PLACE_DENSITY    = 0.60

# The machine is shared, so the flow gets two threads
export NUM_CORES ?= 2
