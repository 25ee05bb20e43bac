slc_port_pkg.sv
slc_port_split.sv
slc_port_rob.sv
slc_port_rd.sv
slc_port_bresp.sv
slc_port_reg_slice.sv
slc_port_wr.sv
slc_port.sv
