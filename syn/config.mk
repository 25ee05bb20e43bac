export PLATFORM         = asap7
export DESIGN_NAME      = $(SLC_TOP)
export DESIGN_NICKNAME  = $(SLC_TOP)
export VERILOG_FILES    = $(SLC_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(SLC_INCLUDE_DIRS)
export SDC_FILE         = $(SLC_SYN_DIR)/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(SLC_SYN_DIR)/hierarchy.tcl
# Only the units named by synth.sh keep their hierarchy. The platform default
# would also keep every other module above 1,000 gates.
export SYNTH_MINIMUM_KEEP_SIZE = 100000000

include $(SLC_SYN_DIR)/asap7.mk

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

include $(SLC_SYN_DIR)/slice_params.mk
