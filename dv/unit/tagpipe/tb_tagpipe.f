+incdir+rtl/include
+incdir+dv/unit/tagpipe
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
-F rtl/common/common.f
rtl/slice/slc_tagpipe_pkg.sv
rtl/slice/slc_repl.sv
rtl/slice/slc_excl.sv
rtl/slice/slc_replay.sv
rtl/slice/slc_tagpipe_decide.sv
rtl/slice/slc_tagpipe_lookup.sv
rtl/slice/slc_tagpipe_commit.sv
rtl/slice/slc_tagpipe_store.sv
rtl/slice/slc_tagpipe_setwr.sv
rtl/slice/slc_tagpipe_fields.sv
rtl/slice/slc_tagpipe_land.sv
rtl/slice/slc_tagpipe_alloc.sv
rtl/slice/slc_tagpipe_issue.sv
rtl/slice/slc_tagpipe_hazard.sv
rtl/slice/slc_tagpipe_park.sv
rtl/slice/slc_tagpipe.sv
dv/top/tb_commit_mon.sv
dv/unit/tagpipe/tb_tagpipe.sv
