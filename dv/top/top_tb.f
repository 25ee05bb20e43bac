-f rtl/slc8.f
+incdir+dv/top
dv/top/tb_pkg.sv
dv/top/tb_commit_mon.sv
dv/top/tb_rport_probe.sv
dv/top/tb_walk_probe.sv
dv/top/tb_model_pkg.sv
dv/top/tb_requester.sv
dv/top/tb_memory.sv
dv/top/tb_top.sv
