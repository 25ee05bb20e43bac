include $(SLC_PNR_DIR)/slice.mk
