# PRDATA is compared where an APB master samples it, in an access phase with
# PREADY high that follows a setup phase or a wait state, and both designs
# start from reset. PREADY is kept inside the view rather than compared,
# because a compared output would cut the PRDATA cone at it.
[gold]
plugin -i slang
read_slang -Igold/rtl/include gold/rtl/pkg/slc_pkg.sv gold/rtl/common/slc_rst_stage.sv gold/rtl/csr/slc_csr_pkg.sv gold/rtl/csr/slc_csr_errors.sv gold/rtl/csr/slc_csr.sv csr_apb_view.sv --top csr_apb_view
prep -top csr_apb_view
flatten
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -zinit -w

[gate]
plugin -i slang
read_slang -Igate/rtl/include gate/rtl/pkg/slc_pkg.sv gate/rtl/common/slc_rst_stage.sv gate/rtl/csr/slc_csr_pkg.sv gate/rtl/csr/slc_csr_errors.sv gate/rtl/csr/slc_csr.sv csr_apb_view.sv --top csr_apb_view
prep -top csr_apb_view
flatten
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -zinit -w

[match *]
gold-nomatch u_csr.prdata_q
gold-nomatch u_csr.prdata_o
gold-nomatch prdata
gold-nomatch view_open_q
gold-nomatch pready
gold-nomatch u_csr.pready_o
gold-nomatch u_csr.ready_q
gold-nomatch u_csr.access
gold-nomatch u_csr.complete
gold-nomatch u_csr.waiting
gold-nomatch u_csr.rst_n
gold-nomatch u_csr.u_rst_stage.*

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
xprop off
engine abc pdr
