+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
-F rtl/common/common.f
rtl/slice/slc_slice_rsp.sv
dv/unit/data/tb_rsp.sv
