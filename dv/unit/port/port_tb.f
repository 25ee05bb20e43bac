+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
-F rtl/common/common.f
-F rtl/port/port.f
dv/unit/port/tb_slc_port.sv
