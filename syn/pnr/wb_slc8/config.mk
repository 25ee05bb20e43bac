export CORE_UTILIZATION = 35
include $(SLC_PNR_DIR)/unit.mk
