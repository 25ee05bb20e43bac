export PLATFORM         = asap7
export DESIGN_NAME      = $(SLC_TOP)
export DESIGN_NICKNAME  = $(SLC_NICKNAME)
export VERILOG_FILES    = $(SLC_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(SLC_INCLUDE_DIRS)
export SDC_FILE         = $(SLC_PNR_DIR)/top.sdc

# SYNTHESIS
# The slice is a Liberty cell here, so the flow reads it as a black box and
# only its abstract is placed.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export SYNTH_HIERARCHICAL = 0

# MACROS
# RAM macros of the ports and memory ports, and the slice laid out alone
SLC_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
             fakeram7_256x32 fakeram7_128x64 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SLC_RAM_LIBS = $(foreach macro,$(SLC_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS  = $(foreach macro,$(SLC_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef) \
                          $(SLC_SLICE_DIR)/slc_slice.lef
export ADDITIONAL_LIBS  = $(SLC_RAM_LIBS) $(SLC_SLICE_DIR)/slc_slice_WC.lib
export ADDITIONAL_GDS   = $(SLC_SLICE_DIR)/6_final.gds
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# ASAP7 CORNERS
# Each corner times the slice with its own abstract.
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(SLC_RAM_LIBS) $(SLC_SLICE_DIR)/slc_slice_WC.lib
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(SLC_RAM_LIBS) $(SLC_SLICE_DIR)/slc_slice_BC.lib
export ADDER_MAP_FILE  :=

# FLOORPLAN AND POWER
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
export PDN_TCL          = $(SLC_PNR_DIR)/pdn_top.tcl
export POST_PDN_TCL     = $(SLC_PNR_DIR)/pdn_check.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(SLC_PNR_DIR)/corners.tcl
