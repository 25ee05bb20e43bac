slc_csr_pkg.sv
slc_csr_errors.sv
slc_csr.sv
