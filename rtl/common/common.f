slc_fifo.sv
slc_rr_arb.sv
slc_rst_sync.sv
slc_rst_stage.sv
slc_ram_sp.sv
slc_ram_1r1w.sv
slc_ecc_tag_enc.sv
slc_ecc_tag_dec.sv
slc_ecc_data_enc.sv
slc_ecc_data_dec.sv
