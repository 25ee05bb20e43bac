slc_tagpipe_pkg.sv
slc_repl.sv
slc_excl.sv
slc_replay.sv
slc_tagpipe_decide.sv
slc_tagpipe_lookup.sv
slc_tagpipe_commit.sv
slc_tagpipe_store.sv
slc_tagpipe_setwr.sv
slc_tagpipe_fields.sv
slc_tagpipe_land.sv
slc_tagpipe_alloc.sv
slc_tagpipe_issue.sv
slc_tagpipe_hazard.sv
slc_tagpipe_park.sv
slc_tagpipe.sv
slc_maint.sv
slc_mshr_buf.sv
slc_mshr_fill_queue.sv
slc_mshr_cam.sv
slc_mshr_state.sv
slc_mshr_serve.sv
slc_mshr_install.sv
slc_mshr_mark.sv
slc_mshr.sv
slc_wb_queue.sv
slc_wb.sv
slc_data_group.sv
slc_data_array.sv
slc_data_opq.sv
slc_data_fifo.sv
slc_data_err.sv
slc_data_write.sv
slc_data_info.sv
slc_data_pkg.sv
slc_data_seq.sv
slc_data.sv
slc_slice_req.sv
slc_slice_rsp.sv
slc_slice_ack.sv
slc_slice_err.sv
slc_slice_glue.sv
slc_slice.sv
