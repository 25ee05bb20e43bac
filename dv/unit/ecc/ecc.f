+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
rtl/common/slc_ecc_data_enc.sv
rtl/common/slc_ecc_data_dec.sv
dv/unit/ecc/tb_ecc.sv
