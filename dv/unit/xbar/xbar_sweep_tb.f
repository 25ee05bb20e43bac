+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
-F rtl/common/common.f
-F rtl/xbar/xbar.f
dv/unit/xbar/tb_slc_xbar_sweep.sv
