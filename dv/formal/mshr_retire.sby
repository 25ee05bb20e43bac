[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -I . slc_pkg.sv slc_rst_stage.sv slc_fifo.sv slc_rr_arb.sv slc_ram_1r1w.sv mshr_macros.sv slc_mshr_buf.sv slc_mshr_fill_queue.sv slc_mshr_cam.sv slc_mshr_state.sv slc_mshr_serve.sv slc_mshr_install.sv slc_mshr_mark.sv slc_mshr.sv mshr_top.sv --top slc_mshr_proof -G ENTRIES=2 -G TARGETS=2
prep -top slc_mshr_proof
chformal -assert -remove */c:*unique_p*

[files]
../../rtl/include/slc_assert.svh
../../rtl/pkg/slc_pkg.sv
../../rtl/common/slc_rst_stage.sv
../../rtl/common/slc_fifo.sv
../../rtl/common/slc_rr_arb.sv
../../rtl/common/slc_ram_1r1w.sv
mshr_macros.sv
../../rtl/slice/slc_mshr_buf.sv
../../rtl/slice/slc_mshr_fill_queue.sv
../../rtl/slice/slc_mshr_cam.sv
../../rtl/slice/slc_mshr_state.sv
../../rtl/slice/slc_mshr_serve.sv
../../rtl/slice/slc_mshr_install.sv
../../rtl/slice/slc_mshr_mark.sv
../../rtl/slice/slc_mshr.sv
mshr_top.sv
