# Usage: openroad -no_init -exit dv/gate/write_netlist.tcl with GATE_ODB and GATE_NETLIST set
read_db $::env(GATE_ODB)
write_verilog $::env(GATE_NETLIST)
