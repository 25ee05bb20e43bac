export DIE_AREA = 0 0 140 140
export MACRO_PLACEMENT_TCL = $(SLC_PNR_DIR)/mshr_slc2/macros.tcl
include $(SLC_PNR_DIR)/unit.mk
