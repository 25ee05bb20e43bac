Known issues
============

This is the one list of what does not yet work or is not yet built. Each line
gives the item and its reason. Tests listed under failing tests still run in
``make test``; the runner reports them separately and does not count them as
failures.

Failing tests
-------------

- ``top_epoch_hold``: its stimulus makes slice 4's walker pass late with a
  CLEAN flush while every B response is held. Urgent walk steps now go ahead
  of flush steps, so no pass runs late and its three checks of the hold
  fail. No stimulus that the issue order at T0 allows made a pass late at
  the top level: the closest was a pass of 3,937 of 4,096 cycles under a
  miss stream into one slice. The hold itself is checked by ``csr_epochs``,
  which drives a starved slice directly.

Features not yet built
----------------------

- Coverage (``make coverage``) runs outside CI, because one run of both
  variants takes about an hour. Its last run covered every test of both
  variants, and the gap tests ``slice_err_bursts``, ``tagpipe_rcw`` and
  ``slice_maint_init_stall`` were run with coverage on their own after it
  (Test plan, Coverage).

Missed targets
--------------

- Slice area: ``make synth-slice VARIANT=slc8`` maps ``slc_slice`` to
  75,860 cells, of which 217 are macros, so 75,643 cells of logic against the
  target of 60,000. This is the best figure after three passes (168,006
  before them, 106,926 after the first, 88,365 after the second). The slc2
  slice (``make synth-slice VARIANT=slc2``) has 70,412 cells of logic
  besides its 217 macros. The
  per-unit table, and for each unit over its budget what would remove the
  rest and what it would cost, are in the Synthesis notes (Slice area
  budget).
- Timing at 600 MHz: ``make synth VARIANT=slc8`` gives a worst setup slack
  of -8 ps (total -698 ps over 88 endpoints) and ``make synth VARIANT=slc2``
  -9 ps (total -180 ps over 22 endpoints) at the slow corner before
  placement. Every failing endpoint is a bank request register of the data
  array, behind one unbuffered inverter that drives 33 loads (Synthesis,
  Worst paths). ``make synth-slice VARIANT=slc8`` meets 1667 ps with +52 ps.
  This is the best figure after three passes (-753 ps before them, -43 ps
  after the first, -29 ps after the second, all in slc8).
- Layout: ``make pnr VARIANT=slc2 PNR_BLOCKS=slice`` has not laid the
  slice out to the end. Both runs stop in detailed placement
  (``DPL-0036``), the better one with two repeaters left in a rowless
  channel between data bank macros, so there is no clock tree, routed slice,
  DRC count or abstract. The slc8 slice and both top levels have not been
  run. The gate-level run has been made on the synthesized slc2 slice
  netlist and, with the reset check from X only, on two placed ones, but
  not on a clock tree or routed netlist (Synthesis, Layout results and
  Gate-level run).
- Timing in layout: after placement the slc2 slice misses 1667 ps by
  2,467 ps at the slow corner (total -7,727,563 ps). The worst path is the
  data array's read word mux and decoder over the 128 bank macros, spread
  across a 979 um die, and the reset input fails its recovery check by
  592 ps. Registers next to each group of bank macros and a staged reset
  inside the slice would be needed (Synthesis, Layout results).

Weaknesses found
----------------

- A flush that finds no free write-back entry commits its step with
  ``again`` and revisits the set at once, so a CLEAN of dirty lines under
  slow B responses keeps the maintenance slot, which goes ahead of new
  requests, for as long as the write-back entries stay busy. In
  ``top_flush_walker`` the longest read into the flushed slice waited 4,071
  cycles (45,640 before urgent walk steps went ahead of flush steps). A
  revisit that waits for a write-back release was tried and not kept: it
  cut that wait to 65 cycles, but misses reached T4 ahead of the waiting
  revisit after each release, so a CLEAN_INV under misses in a quarter of
  the cycles had not finished after 600,000 cycles in the maintenance unit
  bench. The tag pipeline would have to keep a released entry for the
  waiting revisit.
- In a trial stimulus for ``top_epoch_hold`` (misses at memory latency 60 to
  80 cycles with a scrub on every walk step, not kept) the reference model
  reported a walker pass of slice 4 starting 3,978 cycles after the previous
  one. It was not investigated.
- ``slc_data_info`` keeps 8 x 46 bits on a 32 x 46 regfile macro, which
  costs more silicon than its flops would (design review A6), and the replay
  payload (16 x 13 bits since this pass) sits on a macro for the same size.
  Both were kept on macros because flops would add several hundred cells.

Flow
----

- ``dv/top/tb_model_pkg.sv`` is not checked by the formatter, because
  Verible cannot parse a select on a function result in it. ``make lint``
  prints it as not checked.
- CI misses its half-hour aim: ``.ci/run`` on 8 cores took about 69 minutes
  (4,133 s), most of it the C++ compilation of the top-level testbench once
  per variant, the unit bench builds of the mutant copies and, since the
  mutant run proves its equivalent survivors, 469 s of ``eqy``.
