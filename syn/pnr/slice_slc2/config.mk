include $(SLC_PNR_DIR)/slice.mk
include $(SLC_PNR_DIR)/../slice_params.mk
