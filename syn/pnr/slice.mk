export PLATFORM         = asap7
export DESIGN_NAME      = $(SLC_TOP)
export DESIGN_NICKNAME  = $(SLC_NICKNAME)
export VERILOG_FILES    = $(SLC_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(SLC_INCLUDE_DIRS)
export SDC_FILE         = $(SLC_PNR_DIR)/slice.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export SYNTH_HIERARCHICAL = 0

# ASAP7 CORNERS
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE  :=

# MACROS
SLC_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
             fakeram7_256x32 fakeram7_128x64 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(SLC_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SLC_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2
# Rows are cut 3 um around each macro, 1 um past its halo, so that no
# sliver of rows is left between stacked macros where no M5 stripe lands.
export MACRO_ROWS_HALO_X = 3
export MACRO_ROWS_HALO_Y = 3

# FLOORPLAN AND POWER
# The slice is a block of the top level, so its grid stops at M5 with its
# pins there, and the macros' M4 rails are strapped to the M5 stripes.
export CORE_UTILIZATION = 50
export PLACE_DENSITY    = 0.60
export PDN_TCL          = $(SLC_PNR_DIR)/pdn_block.tcl
export POST_PDN_TCL     = $(SLC_PNR_DIR)/pdn_check.tcl

# REPORTS
export POST_FINAL_REPORT_TCL = $(SLC_PNR_DIR)/corners.tcl
