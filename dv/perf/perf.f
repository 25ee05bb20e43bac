-f rtl/slc8.f
dv/perf/tb_perf.sv
