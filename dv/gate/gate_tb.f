+incdir+rtl/include
rtl/pkg/slc_pkg.sv
rtl/pkg/slc_ecc_pkg.sv
-F rtl/common/common.f
-F rtl/port/port.f
-F rtl/xbar/xbar.f
-F rtl/mem/mem.f
-F rtl/part/part.f
-F rtl/csr/csr.f
-F rtl/slice/slice.f
rtl/top/slc_top.sv
dv/gate/slc_gate_macros.sv
dv/top/tb_pkg.sv
dv/top/tb_commit_mon.sv
dv/top/tb_rport_probe.sv
dv/top/tb_walk_probe.sv
dv/top/tb_model_pkg.sv
dv/top/tb_requester.sv
dv/top/tb_memory.sv
dv/gate/slc_gate_slice.sv
