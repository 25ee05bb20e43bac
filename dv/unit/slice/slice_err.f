+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
-F rtl/common/common.f
rtl/slice/slc_slice_err.sv
dv/unit/slice/tb_slice_err.sv
