export PLATFORM         = asap7
export DESIGN_NAME      = $(SLC_TOP)
export DESIGN_NICKNAME  = $(SLC_TOP)
export VERILOG_FILES    = $(SLC_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(SLC_INCLUDE_DIRS)
export SDC_FILE         = $(SLC_SYN_DIR)/constraints.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS       = -noabc
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(SLC_SYN_DIR)/hierarchy.tcl
# Only the units named by synth.sh keep their hierarchy. The platform default
# would also keep every other module above 1,000 gates.
export SYNTH_MINIMUM_KEEP_SIZE = 100000000

# ASAP7 CORNERS
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE  :=

# MACROS
# Every candidate of the RAM wrappers is listed, used or not.
SLC_MACROS = fakeram7_2048x39 fakeram7_256x256 fakeram_256x128 fakeram_256x64 \
             fakeram7_256x32 fakeram7_128x64 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS  = $(foreach macro,$(SLC_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS  = $(foreach macro,$(SLC_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = 2 2

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55
