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

Features not yet built
----------------------

- Coverage and formal targets in CI.
- ``make pnr`` has no script yet, so nothing has been placed or routed.

Missed targets
--------------

- Slice area: ``make synth-slice VARIANT=slc8`` maps ``slc_slice`` to
  88,581 cells, of which 216 are macros, so 88,365 cells of logic against the
  target of 60,000. This is the best figure after two restructuring passes
  (168,006 before them, 106,926 after the first). The per-unit table and the
  largest items left are in the Synthesis notes. The tag pipeline, the MSHR
  and the replay queue hold most of the excess.
- Timing at 600 MHz: ``make synth VARIANT=slc8`` gives a worst setup slack
  of -29 ps over 2 endpoints at the slow corner before placement, both on
  the write burst state of a port (``u_wr.cur_valid_q`` and the B response
  emitter) from ``s_awsize_i``, which carries 500 ps of input delay. This is
  the best figure after two passes (-753 ps over 17,452 endpoints before
  them, -43 ps over 18 after the first). ``make synth VARIANT=slc2`` and
  ``make synth-slice VARIANT=slc8`` meet 1667 ps. Registering the AW channel
  would remove the path and add a cycle from AW to the first write op.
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
- Three files are past the point where a module is split: ``slc_tagpipe.sv``
  (about 710 lines of code with its declarations and assertions),
  ``slc_mshr.sv`` (680) and ``slc_data.sv`` (620). The tag pipeline's set
  write and error correction, and the MSHR's fill request queue, are the
  natural next cuts.

Flow
----

- The RTL is laid out by hand in Verible's style but has not been passed
  through ``verible-verilog-format``, because the formatter splits the
  arguments of the assertion macros (``$stable(x)`` becomes ``$stable``
  and ``(x)`` on two lines). The files would need format-off markers
  around their assertion sections first.
- CI misses the 10-minute aim for lint, test and elab: about 31 minutes on
  8 cores while other builds shared the machine, and about 50 minutes with
  the mutants, against the half-hour aim. Most of the time is the C++
  compilation of the top-level testbench, once per variant, and the unit
  bench builds of the mutant copies.
