Known issues
============

This is the one list of what does not yet work or is not yet built. Each line
gives the item and its reason. Tests listed under failing tests still run in
``make test``; the runner reports them separately and does not count them as
failures.

Failing tests
-------------

- ``perf_read_bw_offset``: slc8 64 B reads that start 32 B into a line reach
  114.2 of the 115 B per cycle target. Each such read is two line ops of one
  beat, and a port splits one line op per cycle, so the pattern has no slack
  left for slice conflicts between ports.

Features not yet built
----------------------

- Decay: stamps written from epochs, the dead step of the victim order, and
  the walker's restamping. Stamps are written as zero.
- Flush engine, walker and data scrub in ``slc_maint``, with the
  ``slc_flush``/``slc_wait_idle`` testbench tasks.
- Coverage, formal and mutant targets in CI.

Missed targets
--------------

- Slice area: ``make synth-slice VARIANT=slc8`` maps ``slc_slice`` to
  135,428 cells, of which 191 are macros, against the target of 60,000
  cells of logic. The largest parts are the MSHR control (25,652 cells), the
  tag pipeline (16,861, plus 9,514 in the replay queue), the write-back
  control (12,543) and the per-port response queues (10,948). No reduction
  has been attempted yet.
- Read-hit bandwidth at a 32 B offset, see ``perf_read_bw_offset`` above.

Flow
----

- The RTL is laid out by hand in Verible's style but has not been passed
  through ``verible-verilog-format``, because the formatter splits the
  arguments of the assertion macros (``$stable(x)`` becomes ``$stable``
  and ``(x)`` on two lines). The files would need format-off markers
  around their assertion sections first.
- CI takes about 25 minutes on an 8-core machine against the 10-minute aim,
  mutants included. Most of it is the C++ compilation of the three top-level
  testbenches per variant and the 30 mutant builds.

- ``make synth`` on a whole variant stops in Yosys, because the kept
  hierarchy names do not match the parameterized module names. The slice is
  synthesized alone by ``make synth-slice``.
- ``make pnr`` has no script yet, so nothing has been placed, routed or
  timed.
