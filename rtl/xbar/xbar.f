slc_xbar_pipe.sv
slc_xbar_credit.sv
slc_xbar_merge.sv
slc_xbar_read_queue.sv
slc_xbar_req.sv
slc_xbar_rsp.sv
slc_xbar.sv
