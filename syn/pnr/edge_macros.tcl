source $::env(SLC_PNR_DIR)/macros.tcl

place_at_core_edge
