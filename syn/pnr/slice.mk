export PLATFORM         = asap7
export DESIGN_NAME      = $(SLC_TOP)
export DESIGN_NICKNAME  = $(SLC_NICKNAME)
export VERILOG_FILES    = $(SLC_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(SLC_INCLUDE_DIRS)
export SDC_FILE         = $(SLC_PNR_DIR)/unit.sdc

# SYNTHESIS
# The units are Liberty cells here, so the flow reads them as black boxes
# and places only their abstracts.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export SYNTH_HIERARCHICAL = 0

include $(SLC_PNR_DIR)/../slice_params.mk
export VERILOG_TOP_PARAMS = $(SLICE_PARAMS_$(SLC_VARIANT))

# UNIT ABSTRACTS
SLC_UNITS      = data:slc_data mshr:slc_mshr wb:slc_wb tagpipe:slc_tagpipe glue:slc_slice_glue
unit_results   = $(SLC_UNITS_DIR)/$(1)_$(SLC_VARIANT)/results/asap7/$(1)_$(SLC_VARIANT)/base
unit_view      = $(foreach unit,$(SLC_UNITS),$(call unit_results,$(word 1,$(subst :, ,$(unit))))/$(word 2,$(subst :, ,$(unit)))$(1))
export ADDITIONAL_LEFS  = $(call unit_view,.lef)
export ADDITIONAL_LIBS  = $(call unit_view,_WC.lib)
export ADDITIONAL_GDS   = $(foreach unit,$(SLC_UNITS),$(call unit_results,$(word 1,$(subst :, ,$(unit))))/6_final.gds)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ASAP7 CORNERS
# Each corner times the units with their own abstracts.
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(call unit_view,_WC.lib)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(call unit_view,_BC.lib)
export ADDER_MAP_FILE  :=

# FLOORPLAN
export CORE_MARGIN      = 2
export CORE_AREA        = $(CORE_MARGIN) $(CORE_MARGIN) \
                          $(shell echo "$(word 3,$(DIE_AREA)) - $(CORE_MARGIN)" | bc) \
                          $(shell echo "$(word 4,$(DIE_AREA)) - $(CORE_MARGIN)" | bc)
export PLACE_DENSITY    = 0.60
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3

# POWER
export PDN_TCL          = $(SLC_PNR_DIR)/pdn_slice.tcl
export POST_PDN_TCL     = $(SLC_PNR_DIR)/pdn_check.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(SLC_PNR_DIR)/corners.tcl
