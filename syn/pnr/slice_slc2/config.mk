include $(SLC_PNR_DIR)/slice.mk

# SLC2 SLICE
# Only the slice takes the variant's parameters, so that a unit named in
# place of it runs through the same settings.
ifeq ($(SLC_TOP),slc_slice)
export VERILOG_TOP_PARAMS = NUM_PORTS 2 SLICE_BITS 1 HAS_STAMP 0
endif
