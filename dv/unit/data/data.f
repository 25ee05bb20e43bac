+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
-F rtl/common/common.f
rtl/slice/slc_data_group.sv
rtl/slice/slc_data_array.sv
rtl/slice/slc_data_opq.sv
rtl/slice/slc_data_fifo.sv
rtl/slice/slc_data_err.sv
rtl/slice/slc_data_write.sv
rtl/slice/slc_data_info.sv
rtl/slice/slc_data_pkg.sv
rtl/slice/slc_data_seq.sv
rtl/slice/slc_data.sv
dv/unit/data/tb_data.sv
