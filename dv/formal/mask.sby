# Mask compliance: a committed allocation lies in the requester's way mask as the tables gave
# it at T3, the one read of the tables for that op. Full proof (PDR), slc2-sized lookup with
# stamps on, so the dead-line choice is covered.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --top mask_harness slc_pkg.sv slc_ecc_pkg.sv slc_tagpipe_pkg.sv slc_repl.sv slc_tagpipe_lookup.sv slc_tagpipe_decide.sv mask_harness.sv
prep -top mask_harness

[files]
../../rtl/pkg/slc_pkg.sv
../../rtl/pkg/slc_ecc_pkg.sv
../../rtl/include/slc_assert.svh
../../rtl/slice/slc_tagpipe_pkg.sv
../../rtl/slice/slc_repl.sv
../../rtl/slice/slc_tagpipe_lookup.sv
../../rtl/slice/slc_tagpipe_decide.sv
mask_harness.sv
