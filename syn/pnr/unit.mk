export PLATFORM         = asap7
export DESIGN_NAME      = $(SLC_TOP)
export DESIGN_NICKNAME  = $(SLC_NICKNAME)
export VERILOG_FILES    = $(SLC_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(SLC_INCLUDE_DIRS)
export SDC_FILE         = $(SLC_PNR_DIR)/unit.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export SYNTH_HIERARCHICAL = 0

include $(SLC_PNR_DIR)/../asap7.mk
include $(SLC_PNR_DIR)/../slice_params.mk

# FLOORPLAN
# The block file gives the die, as an area or as a utilization, and the
# macro placement. The macro placer only sees macros that the block file
# left unplaced.
export CORE_MARGIN     ?= 2
ifneq ($(DIE_AREA),)
export CORE_AREA        = $(CORE_MARGIN) $(CORE_MARGIN) \
                          $(shell echo "$(word 3,$(DIE_AREA)) - $(CORE_MARGIN)" | bc) \
                          $(shell echo "$(word 4,$(DIE_AREA)) - $(CORE_MARGIN)" | bc)
endif
export MACRO_PLACEMENT_TCL ?= $(SLC_PNR_DIR)/edge_macros.tcl
export PLACE_DENSITY   ?= 0.60

# MACRO ROWS
# Rows stop 3 um from every macro edge, so that no sliver of rows is left
# where no M5 stripe lands. The pin channels between macro columns are wider
# than twice that, so they keep rows.
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3

# TIMING REPAIR
# Hold is repaired to 20 ps past zero at clock tree synthesis and after global
# routing, because detailed routing shifts the fast corner's short paths by
# about that much and no repair runs after it.
export HOLD_SLACK_MARGIN = 20

# POWER
# A unit is a block of the slice, so its grid stops at M5 with its pins there,
# and the macros' M4 rails are strapped to the M5 stripes.
export PDN_TCL          = $(SLC_PNR_DIR)/pdn_block.tcl
export POST_PDN_TCL     = $(SLC_PNR_DIR)/pdn_check.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(SLC_PNR_DIR)/corners.tcl
