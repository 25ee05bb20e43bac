# VARIANT PARAMETERS
# A slice or a unit laid out alone takes the values that slc_top gives it in
# the variant, so that a unit named in place of the slice runs through the
# same settings.
SLICE_PARAMS_slc2 = NUM_PORTS 2 SLICE_BITS 1 HAS_STAMP 0
SLICE_PARAMS_slc8 = NUM_PORTS 4 SLICE_BITS 3 HAS_STAMP 1

UNIT_PARAMS_slc2_slc_slice       = $(SLICE_PARAMS_slc2)
UNIT_PARAMS_slc8_slc_slice       = $(SLICE_PARAMS_slc8)
UNIT_PARAMS_slc2_slc_tagpipe     = $(SLICE_PARAMS_slc2)
UNIT_PARAMS_slc8_slc_tagpipe     = $(SLICE_PARAMS_slc8)
UNIT_PARAMS_slc2_slc_mshr        = NUM_PORTS 2 SLICE_BITS 1
UNIT_PARAMS_slc8_slc_mshr        = NUM_PORTS 4 SLICE_BITS 3
UNIT_PARAMS_slc2_slc_data        = NUM_PORTS 2 WDB_LINES 8
UNIT_PARAMS_slc8_slc_data        = NUM_PORTS 4 WDB_LINES 16
UNIT_PARAMS_slc2_slc_wb          = SLICE_BITS 1
UNIT_PARAMS_slc8_slc_wb          = SLICE_BITS 3
UNIT_PARAMS_slc2_slc_slice_glue  = NUM_PORTS 2
UNIT_PARAMS_slc8_slc_slice_glue  = NUM_PORTS 4
UNIT_PARAMS_slc2_slc_port        = DATA_W 128 PORT_INDEX 0 SLICE_BITS 1
UNIT_PARAMS_slc8_slc_port        = DATA_W 256 PORT_INDEX 0 SLICE_BITS 3
UNIT_PARAMS_slc2_slc_xbar        = NUM_PORTS 2 NUM_SLICES 2
UNIT_PARAMS_slc8_slc_xbar        = NUM_PORTS 4 NUM_SLICES 8
UNIT_PARAMS_slc8_slc_xbar_req    = NUM_PORTS 4 NUM_SLICES 8
UNIT_PARAMS_slc8_slc_xbar_rsp    = NUM_PORTS 4 NUM_SLICES 8
UNIT_PARAMS_slc2_slc_mem         = DATA_W 128 NUM_SLICES 2
UNIT_PARAMS_slc8_slc_mem         = DATA_W 256 NUM_SLICES 4
UNIT_PARAMS_slc2_slc_part_csr    = NUM_SLICES 2
UNIT_PARAMS_slc8_slc_part_csr    = NUM_SLICES 8

ifneq ($(UNIT_PARAMS_$(SLC_VARIANT)_$(SLC_TOP)),)
export VERILOG_TOP_PARAMS = $(UNIT_PARAMS_$(SLC_VARIANT)_$(SLC_TOP))
endif
