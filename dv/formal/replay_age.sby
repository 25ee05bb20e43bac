[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS slc_pkg.sv slc_ecc_pkg.sv slc_tagpipe_pkg.sv slc_ram_1r1w.sv asap7_macros.v slc_replay.sv replay_age_harness.sv --top replay_age_harness
prep -top replay_age_harness

[files]
../../rtl/include/slc_assert.svh
../../rtl/pkg/slc_pkg.sv
../../rtl/pkg/slc_ecc_pkg.sv
../../rtl/slice/slc_tagpipe_pkg.sv
../../rtl/common/slc_ram_1r1w.sv
../../syn/asap7_macros.v
../../rtl/slice/slc_replay.sv
replay_age_harness.sv
