# The die follows the units' abstracts: the data unit along the bottom, the
# MSHRs, the tag pipeline and the write-backs above it, and the glue above
# the tag pipeline, with 20 um channels between them.
include $(SLC_PNR_DIR)/slice.mk
unit_size = $(shell awk '/^ *SIZE/ {print $$2, $$4; exit}' $(call unit_results,$(1))/$(2).lef 2>/dev/null)
export DIE_AREA = 0 0 $(shell echo "$(call unit_size,data,slc_data) $(call unit_size,mshr,slc_mshr) \
  $(call unit_size,tagpipe,slc_tagpipe) $(call unit_size,wb,slc_wb) $(call unit_size,glue,slc_slice_glue)" | \
  awk '{ upper = $$3 + $$5 + $$7 + 80; width = ($$1 > upper ? $$1 + 40 : upper); \
         top = $$4; if ($$6 + $$10 + 20 > top) top = $$6 + $$10 + 20; if ($$8 > top) top = $$8; \
         print width, $$2 + top + 60 }')
export MACRO_PLACEMENT_TCL = $(SLC_PNR_DIR)/slice_slc2/macros.tcl
