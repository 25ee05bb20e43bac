+incdir+rtl/include
+incdir+dv/unit/csr
rtl/pkg/slc_pkg.sv
rtl/common/slc_rst_stage.sv
-F rtl/part/part.f
-F rtl/csr/csr.f
dv/unit/csr/tb_csr.sv
