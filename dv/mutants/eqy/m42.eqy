# The beat on wr_o is compared while wr_valid_o is asserted, and every other output in every
# cycle. Both designs start from reset, and registers without a reset start from zero.
# The designs are read without SYNTHESIS and without assertions, so the line buffer is the
# behavioral RAM model. It is mapped to registers, so that its read address is compared only
# through the data it returns.
[gold]
plugin -i slang
read_slang --no-synthesis-define --ignore-assertions -Igold/rtl/include gold/rtl/pkg/slc_pkg.sv gold/rtl/port/slc_port_pkg.sv gold/rtl/common/slc_fifo.sv gold/rtl/common/slc_ram_1r1w.sv gold/rtl/port/slc_port_split.sv gold/rtl/port/slc_port_bresp.sv gold/rtl/port/slc_port_reg_slice.sv gold/rtl/port/slc_port_wr.sv port_wr_view.sv --top port_wr_view
prep -top port_wr_view
memory_map
flatten
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -zinit -w

[gate]
plugin -i slang
read_slang --no-synthesis-define --ignore-assertions -Igate/rtl/include gate/rtl/pkg/slc_pkg.sv gate/rtl/port/slc_port_pkg.sv gate/rtl/common/slc_fifo.sv gate/rtl/common/slc_ram_1r1w.sv gate/rtl/port/slc_port_split.sv gate/rtl/port/slc_port_bresp.sv gate/rtl/port/slc_port_reg_slice.sv gate/rtl/port/slc_port_wr.sv port_wr_view.sv --top port_wr_view
prep -top port_wr_view
memory_map
flatten
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -zinit -w

[match *]
gold-nomatch u_wr.send_beat_q
gold-nomatch u_wr.send_move
gold-nomatch u_wr.wr_o
gold-nomatch beat
gold-nomatch u_wr.ram_re
gold-nomatch u_wr.ram_raddr
gold-nomatch u_wr.u_lines.re_i
gold-nomatch u_wr.u_lines.raddr_i

# The send valid is merged into every partition that reads it, so that send_beat_q is
# compared together with the valid that guards it.
[partition *]
sticky u_wr.send_valid_q
sticky u_wr.wr_valid_o
sticky wr_valid_o

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
xprop off
engine abc pdr
