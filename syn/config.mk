# Urmia-MDP layout on ASAP7

export DESIGN_NAME     = um_mdp
export DESIGN_NICKNAME = um_mdp
export PLATFORM        = asap7

SYN_DIR := $(dir $(abspath $(DESIGN_CONFIG)))

# Synthesized netlist and constraints
export SYNTH_NETLIST_FILES ?= $(abspath $(SYN_DIR)/../build/synth/um_mdp.v)
export VERILOG_FILES       ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE             = $(SYN_DIR)um_mdp.sdc

# Time the reset release once layout buffers the reset net
export UM_RESET_TIMED = 1

# Register-file macros of the RAM wrapper
# The platform has one Liberty file a macro, which serves both corners.
MACRO_CELLS = fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach cell,$(MACRO_CELLS),$(PLATFORM_DIR)/lef/$(cell).lef)
export ADDITIONAL_LIBS = $(foreach cell,$(MACRO_CELLS),$(PLATFORM_DIR)/lib/NLDM/$(cell).lib)

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
export MACRO_PLACE_HALO = 2 2

# Many inputs of the store buffer load registers with no logic between, and
# each of these paths takes a chain of hold buffers beside its register. At
# the density above the rows there fill up, so that hold repair after global
# routing undoes its own fixes and leaves input paths failing. A sparser
# placement leaves the chains room.
ifeq ($(DESIGN_NAME),um_st)
export CORE_UTILIZATION = 30
export PLACE_DENSITY    = 0.35
endif

# The pivot unit has 1,336 port bits for about 1,100 cells, so its die is
# sized by its pins. At the common utilization the pins need a die
# perimeter of 128 um against 76 um.
ifeq ($(DESIGN_NAME),um_seq_pivot)
export CORE_UTILIZATION = 8
endif

# The operand and result crossbars of the context unit and its 13,128 port
# bits need far more routing tracks than logic area, so the unit gets a
# larger die and a sparser placement. The low utilization keeps the die at
# about 485 um a side for the unit's cell and macro area, and the placement
# density spreads the crossbar cells over it.
ifeq ($(DESIGN_NAME),um_ctx)
export CORE_UTILIZATION = 22
export PLACE_DENSITY    = 0.40
endif

# The whole design, laid out flat, draws the context memories of um_ctx to
# one side of the die, near the rest of the unit
ifeq ($(DESIGN_NAME),um_mdp)
export MACRO_PLACEMENT_TCL = $(SYN_DIR)macro_regions.tcl
endif

# Repair margins, in ps
# Hold buffers go on endpoints that long paths share, and routing then costs
# those paths some 40 ps, so repair keeps setup slack in hand and fixes hold
# with a little to spare.
export SETUP_SLACK_MARGIN = 50
export HOLD_SLACK_MARGIN  = 10


# The register-file macros have no GDS
export GDS_ALLOW_EMPTY = fake.*

# Bar don't-use cells from the first timing repair on
export PRE_FLOORPLAN_TCL = $(SYN_DIR)floorplan.tcl

# Report slack at both corners
export POST_FINAL_REPORT_TCL = $(SYN_DIR)report_corners.tcl
