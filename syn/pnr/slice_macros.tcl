source $::env(SLC_PNR_DIR)/macros.tcl

# UNIT REGIONS
set gap 20
lassign [macro_size u_data] data_width data_height
lassign [macro_size u_mshr] mshr_width mshr_height
lassign [macro_size u_tagpipe] tag_width tag_height
lassign [macro_size u_wb] wb_width wb_height
lassign [macro_size u_glue] glue_width glue_height

set upper [expr { $gap + $data_height + $gap }]
put_macro u_data $gap $gap R0
put_macro u_mshr $gap $upper R0
set tag_left [expr { $gap + $mshr_width + $gap }]
put_macro u_tagpipe $tag_left $upper R0
put_macro u_wb [expr { $tag_left + $tag_width + $gap }] $upper R0
put_macro u_glue $tag_left [expr { $upper + $tag_height + $gap }] R0
