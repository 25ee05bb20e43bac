[gold]
plugin -i slang
read_slang -Igold/rtl/include gold/rtl/pkg/slc_pkg.sv gold/rtl/common/slc_rst_stage.sv gold/rtl/part/slc_part_counters.sv gold/rtl/part/slc_part_epochs.sv gold/rtl/part/slc_part.sv --top slc_part
prep -top slc_part

[gate]
plugin -i slang
read_slang -Igate/rtl/include gate/rtl/pkg/slc_pkg.sv gate/rtl/common/slc_rst_stage.sv gate/rtl/part/slc_part_counters.sv gate/rtl/part/slc_part_epochs.sv gate/rtl/part/slc_part.sv --top slc_part
prep -top slc_part

[strategy sat]
use sat
depth 5
