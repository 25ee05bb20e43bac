export CORE_UTILIZATION = 40
include $(SLC_PNR_DIR)/unit.mk
