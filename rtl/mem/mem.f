slc_mem_rd.sv
slc_mem_wr.sv
slc_mem_order_check.sv
slc_mem.sv
