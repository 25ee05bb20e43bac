+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/common/slc_rst_stage.sv
rtl/common/slc_fifo.sv
rtl/common/slc_rr_arb.sv
rtl/common/slc_ram_1r1w.sv
rtl/slice/slc_mshr_buf.sv
rtl/slice/slc_mshr_fill_queue.sv
rtl/slice/slc_mshr_cam.sv
rtl/slice/slc_mshr_state.sv
rtl/slice/slc_mshr_serve.sv
rtl/slice/slc_mshr_install.sv
rtl/slice/slc_mshr_mark.sv
rtl/slice/slc_mshr.sv
dv/unit/mshr/tb_mshr.sv
