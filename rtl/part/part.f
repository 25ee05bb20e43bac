slc_part_counters.sv
slc_part.sv
