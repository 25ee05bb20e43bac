+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
-F rtl/common/common.f
rtl/slice/slc_wb_queue.sv
rtl/slice/slc_wb.sv
rtl/slice/slc_maint.sv
rtl/slice/slc_tagpipe_alloc.sv
dv/unit/slice/tb_maint.sv
