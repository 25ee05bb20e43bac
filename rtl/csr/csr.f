slc_csr_pkg.sv
slc_csr.sv
