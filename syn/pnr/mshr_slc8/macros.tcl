source $::env(SLC_PNR_DIR)/macros.tcl

# LINE BUFFER AND QUEUES
place_columns [unplaced_macros] 3 3 137 12
