# The arbiter starts from reset in both designs, so the reset state is
# written back as the initial state before the designs are compared.
[gold]
read_verilog -sv -Igold/rtl/include gold/rtl/common/slc_rr_arb.sv
chparam -set N 4 slc_rr_arb
prep -top slc_rr_arb
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[gate]
read_verilog -sv -Igate/rtl/include gate/rtl/common/slc_rr_arb.sv
chparam -set N 4 slc_rr_arb
prep -top slc_rr_arb
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -w

[match *]
gold-nomatch mask_q
gold-nomatch mask_d
gold-nomatch masked_req
gold-nomatch masked_gnt
gold-nomatch plain_gnt

[strategy pdr]
use sby
xprop off
engine abc pdr
