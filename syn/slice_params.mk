# SLICE PARAMETERS
# Only the slice takes the variant's parameters, so that a unit named in
# place of it runs through the same settings.
SLICE_PARAMS_slc2 = NUM_PORTS 2 SLICE_BITS 1 HAS_STAMP 0
SLICE_PARAMS_slc8 = NUM_PORTS 4 SLICE_BITS 3 HAS_STAMP 1

ifeq ($(SLC_TOP),slc_slice)
export VERILOG_TOP_PARAMS = $(SLICE_PARAMS_$(SLC_VARIANT))
endif
