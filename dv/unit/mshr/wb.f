+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/common/slc_rst_stage.sv
rtl/common/slc_fifo.sv
rtl/common/slc_ram_1r1w.sv
rtl/slice/slc_wb_queue.sv
rtl/slice/slc_wb.sv
dv/unit/mshr/tb_wb.sv
