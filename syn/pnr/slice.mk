export PLATFORM         = asap7
export DESIGN_NAME      = $(SLC_TOP)
export DESIGN_NICKNAME  = $(SLC_NICKNAME)
export VERILOG_FILES    = $(SLC_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(SLC_INCLUDE_DIRS)
export SDC_FILE         = $(SLC_PNR_DIR)/unit.sdc

# NETLIST
# The flow's synthesis cannot give parameters to a Liberty cell, so syn/pnr.sh
# writes the slice netlist of units and wires and the flow starts from it.
export SYNTH_NETLIST_FILES = $(SLC_SLICE_NETLIST)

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
# The die follows the units' abstracts: the data unit along the bottom, the
# MSHRs, the tag pipeline and the write-backs above it, and the glue above
# the tag pipeline, with 20 um channels between them.
unit_size = $(shell awk '/^ *SIZE/ {print $$2, $$4; exit}' $(call unit_results,$(1))/$(2).lef 2>/dev/null)
export DIE_AREA = 0 0 $(shell echo "$(call unit_size,data,slc_data) $(call unit_size,mshr,slc_mshr) \
  $(call unit_size,tagpipe,slc_tagpipe) $(call unit_size,wb,slc_wb) $(call unit_size,glue,slc_slice_glue)" | \
  awk '{ upper = $$3 + $$5 + $$7 + 80; width = ($$1 > upper ? $$1 + 40 : upper); \
         top = $$4; if ($$6 + $$10 + 20 > top) top = $$6 + $$10 + 20; if ($$8 > top) top = $$8; \
         print width, $$2 + top + 60 }')
export MACRO_PLACEMENT_TCL = $(SLC_PNR_DIR)/slice_macros.tcl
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

