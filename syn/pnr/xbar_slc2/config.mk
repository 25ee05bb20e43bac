# The crossbar carries every request and response field of two ports and two
# slices (3,372 pins), so its die is set by the pin ring, not by its cells.
export CORE_UTILIZATION = 30
include $(SLC_PNR_DIR)/unit.mk
