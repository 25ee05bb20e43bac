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

- Decay: epoch generators, stamps written from epochs, the dead step of the
  victim order, and the walker's restamping. Stamps are written as zero.
- Flush engine, walker and data scrub in ``slc_maint``, with the flush
  registers and ``slc_flush``/``slc_wait_idle`` testbench tasks.
- Error log, error counters and interrupt registers; ``irq_o`` stays low.
- Coverage, formal and mutant targets in CI.

Missed targets
--------------

None measured yet.
