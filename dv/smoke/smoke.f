+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
-F rtl/common/common.f
-F rtl/port/port.f
-F rtl/xbar/xbar.f
-F rtl/slice/slice.f
-F rtl/mem/mem.f
-F rtl/part/part.f
-F rtl/csr/csr.f
rtl/top/slc_top.sv
dv/smoke/smoke_pkg.sv
dv/smoke/smoke_mem.sv
dv/smoke/tb_smoke.sv
