# Every output is compared in every cycle. Both designs start from reset, and registers
# without a reset start from zero. The designs are read without SYNTHESIS and without
# assertions, so the buffers are the behavioral RAM models.
[gold]
plugin -i slang
read_slang --no-synthesis-define --ignore-assertions -Igold/rtl/include gold/rtl/pkg/slc_pkg.sv gold/rtl/common/slc_rst_stage.sv gold/rtl/common/slc_ram_1r1w.sv gold/rtl/slice/slc_wb_queue.sv gold/rtl/slice/slc_wb.sv --top slc_wb
prep -top slc_wb
flatten
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -zinit -w

[gate]
plugin -i slang
read_slang --no-synthesis-define --ignore-assertions -Igate/rtl/include gate/rtl/pkg/slc_pkg.sv gate/rtl/common/slc_rst_stage.sv gate/rtl/common/slc_ram_1r1w.sv gate/rtl/slice/slc_wb_queue.sv gate/rtl/slice/slc_wb.sv --top slc_wb
prep -top slc_wb
flatten
async2sync
sim -clock clk_i -resetn rst_ni -rstlen 1 -n 1 -zinit -w

[match *]
gold-nomatch around_q

# The busy bits are merged into every partition that reads them, so that around_q is
# compared together with the busy bit that guards it.
[partition *]
sticky busy_q
sticky wb_busy_o

[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
xprop off
engine abc pdr
