export DIE_AREA = 0 0 900 720
export MACRO_PLACEMENT_TCL = $(SLC_PNR_DIR)/data_slc2/macros.tcl
include $(SLC_PNR_DIR)/unit.mk
