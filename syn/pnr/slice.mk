export PLATFORM         = asap7
export DESIGN_NAME      = $(SLC_TOP)
export DESIGN_NICKNAME  = $(SLC_NICKNAME)
export VERILOG_FILES    = $(SLC_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(SLC_INCLUDE_DIRS)
export SDC_FILE         = $(SLC_PNR_DIR)/slice.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export SYNTH_HIERARCHICAL = 0

include $(SLC_PNR_DIR)/../asap7.mk

# MACRO ROWS
# Rows are cut 3 um around each macro, 1 um past its halo, so that no
# sliver of rows is left between stacked macros where no M5 stripe lands.
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3

# FLOORPLAN AND POWER
# The slice is a block of the top level, so its grid stops at M5 with its
# pins there, and the macros' M4 rails are strapped to the M5 stripes.
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
export PDN_TCL          = $(SLC_PNR_DIR)/pdn_block.tcl
export POST_PDN_TCL     = $(SLC_PNR_DIR)/pdn_check.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(SLC_PNR_DIR)/corners.tcl
