include $(SLC_PNR_DIR)/top.mk
