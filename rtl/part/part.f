slc_part_counters.sv
slc_part_epochs.sv
slc_part.sv
