Known issues
============

This is the one list of what does not yet work or is not yet built. Each line
gives the item and its reason. Tests listed under failing tests still run in
``make test``; the runner reports them separately and does not count them as
failures.

Failing tests
-------------

- ``perf_read_bw_offset``: slc8 64 B reads that start 32 B into a line reach
  114.3 of the 115 B per cycle target. Each such read is two line ops of one
  beat, and a port splits one line op per cycle, so the pattern has no slack
  left for slice conflicts between ports.
- ``top_stress_mix``: in slc2 at seed 11 no failed fill is dropped at its
  install, so the test's cover point for ``OUT_INSTALL_DROP`` is not reached
  and the test fails on that check alone. No functional check failed. The
  test was written against the RTL before the response queues were
  restructured, and with the new timing this seed no longer produces the
  case.

Features not yet built
----------------------

- Coverage and formal targets in CI.
- ``make pnr`` has no script yet, so nothing has been placed or routed.

Missed targets
--------------

- Slice area: ``make synth-slice VARIANT=slc8`` maps ``slc_slice`` to
  107,139 cells, of which 213 are macros, so 106,926 cells of logic against
  the target of 60,000 (168,006 before the slice was restructured). The
  per-unit table and the largest items left are in the Synthesis notes.
- Timing at 600 MHz: ``make synth VARIANT=slc2`` gives a worst setup slack
  of -43 ps over 4 endpoints at the slow corner before placement, all on the
  read enables of the PLRU macros, driven by one address flop whose fanout is
  not buffered before placement. ``make synth-slice VARIANT=slc8`` gives
  -191 ps over 50 endpoints, all starting at the tag pipeline's registered
  commit record and running through the replay wake (-191 ps), the PLRU
  write data (-33 ps) and the commit trace (-12 ps), plus the partition
  tables input of the slice to the T3 result register (-68 ps, with the 30%
  input delay of a slice run).
  ``make synth VARIANT=slc8`` gives -43 ps over 18 endpoints: the PLRU
  read enables of every slice as in slc2, and the ports' write burst table
  from ``s_awsize_i`` (-25 ps). It was -753 ps over 17,452 endpoints before
  the slice was restructured.
- Read-hit bandwidth at a 32 B offset, see ``perf_read_bw_offset`` above.

Weaknesses found
----------------

- ``slice_maint_flush_marked`` fails its own cover check at seed 19,
  because no marked MSHR installs after the sweep has passed its set. No
  functional check failed. CI runs it at seed 11, where it passes.
- An MSHR release wakes every op parked on the MSHRs, so a younger miss of a
  set can take an MSHR ahead of an older one when releases come close
  together. This was seen in slc2 at seed 11 with all held fills released
  at once. The tag pipeline notes allow it, and ``top_stress_replay`` checks
  age order only with one release at a time.
- A range flush of the whole 40-bit space is sent to the slices as the
  every-way selector, because the range size in lines is 34 bits wide. It
  selects the same lines and MSHRs.
- Three files are past the point where a module is split: ``slc_mshr.sv``
  (about 690 lines of code), ``slc_data.sv`` (660) and ``slc_tagpipe.sv``
  (630, after its lookup and commit stages moved into files of their own).
  The MSHR's fill request queue and the data unit's operation queue are the
  natural next cuts.
- The mutant table holds 27 rows, three short of the 30 the flow asks for,
  because the lines of m12, m01 and m07 are gone. No further row has been
  drawn yet.

Flow
----

- The RTL is laid out by hand in Verible's style but has not been passed
  through ``verible-verilog-format``, because the formatter splits the
  arguments of the assertion macros (``$stable(x)`` becomes ``$stable``
  and ``(x)`` on two lines). The files would need format-off markers
  around their assertion sections first.
- CI misses the 10-minute aim for lint, test and elab: about 27 minutes on
  8 cores, and about 58 minutes with the mutants, against the half-hour aim.
  Most of the time is the C++ compilation of the top-level testbench, once
  per variant, and the unit bench builds of the mutant copies.
