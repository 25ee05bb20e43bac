include $(SLC_PNR_DIR)/slice.mk

# SLC8 SLICE
# Only the slice takes the variant's parameters, so that a unit named in
# place of it runs through the same settings.
ifeq ($(SLC_TOP),slc_slice)
export VERILOG_TOP_PARAMS = NUM_PORTS 4 SLICE_BITS 3 HAS_STAMP 1
endif
