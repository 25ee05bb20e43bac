Known issues
============

This is the one list of what does not yet work or is not yet built. Each line
gives the item and its reason. Tests listed under failing tests still run in
``make test``, and the runner reports them separately and does not count them
as failures. A test listed with a variant in parentheses is counted so only
in that variant.

Failing tests
-------------

- ``top_epoch_hold``: its stimulus makes slice 4's walker pass late with a
  CLEAN flush while every B response is held. Urgent walk steps now go ahead
  of flush steps, so no pass runs late and its three checks of the hold
  fail. No stimulus that the issue order at T0 allows made a pass late at
  the top level: the closest was a pass of 3,937 of 4,096 cycles under a
  miss stream into one slice. The hold itself is checked by ``csr_epochs``,
  which drives a starved slice directly.
- ``top_stress_long_waits`` (slc2): it runs with no model error and
  reaches the two walker cases, but in slc2 no hold round starves a hit
  read of its response credits, so at seed 11 the longest stay in T4 is 17
  cycles and the latest park on a write-back entry 14 cycles after its B
  response, against more than 64 for both. slc8 reaches every case (Test
  plan, Model rules).

Features not yet built
----------------------

- Coverage (``make coverage``) runs outside CI, because its last run of
  both variants, on commit 6c1aeb8, took 88 minutes (Test plan, Coverage).

Missed targets
--------------

- Slice area: ``make synth-slice VARIANT=slc8`` maps ``slc_slice`` to
  97,883 cells, of which 217 are macros, so 97,666 cells of logic against
  the target of 60,000, and the slc2 slice (``make synth-slice
  VARIANT=slc2``) holds 92,482 (both on commit 3ccd75c). The registered
  block boundaries added 8,730 cells to the slc8 slice (88,936 before
  them), most of them in the response queues' write-back landings (3,125),
  the data unit and its array (4,433, less 1,165 saved in the bank
  groups), the tag pipeline (1,140) and the request queues (1,022). The best figure was 75,643
  after three passes (168,006 before them), before the data array was split
  into bank groups. The per-unit table, with the groups on their own line,
  and for each unit over its budget what would remove the rest, are in the
  Synthesis notes (Slice area budget).
- Layout: ``make pnr`` lays out each variant unit by unit (Synthesis,
  Layout). Every block of both variants passes the boundary check before
  placement (``make pnr-check``), but the release is not made, because
  these blocks have been laid out to the end on this RTL or close to it:

  - ``part`` with csr (slc8) passes: 29,152 cells, routed, no DRC
    violation, setup slack +3.9 ps at WC and +93.5 ps at BC, hold +28.5 ps
    and +19.5 ps (``make pnr VARIANT=slc8 PNR_BLOCKS=part``).
  - ``part`` with csr (slc2) passed on the RTL before the slices got their
    own copy of the active table: 17,378 cells, WC setup +5.6 ps, hold
    +26.0 ps, BC setup +90.7 ps, hold +17.2 ps, no DRC violation. It has
    not been laid out again with the copy.
  - ``mem`` (slc2) misses by -0.5 ps at WC setup after four runs (-7.1 ps,
    -7.1 ps, -4.3 ps before), on ``fill_o``, whose flop also has an
    internal load: 20,259 cells, 3 macros, routed, no DRC violation, WC hold
    +30.1 ps, BC setup +81.6 ps and hold +14.0 ps (``make pnr VARIANT=slc2
    PNR_BLOCKS=mem``, on the RTL whose valid and ready flops have kept port
    copies). A port copy of ``fill_o`` would remove the internal load from
    the output flop.
  - ``port`` (slc2) passed on the port before its output registers, with
    the unit SDC before the 165 ps flop output figure (32,480 cells, WC
    setup +23.3 ps, BC hold +0.6 ps). It has not been laid out again.
  - ``xbar`` (slc2) misses by -0.9 ps at WC setup on its first run on this
    RTL, from the port copy of an ack ready flop to ``slice_ack_ready_o``,
    where the flop and its output buffer took 0.9 ps more than the 165 ps
    flop figure: 16,577 cells, routed, no DRC violation, WC hold +33.1 ps,
    BC setup +88.7 ps and hold +17.1 ps (``make pnr VARIANT=slc2
    PNR_BLOCKS=xbar``). A stronger output buffer or a second run would be
    the next step.
  - ``mshr`` (slc2) misses by -69.0 ps at WC setup on its first run on
    this RTL, on ``err_evt_o``, whose flop sits on a clock leaf about 70 ps
    later than the port reference and also drives internal loads, and by
    -2.1 ps at BC hold into the target RAM macro: 21,984 cells, 10 macros,
    routed, no DRC violation, WC hold +18.4 ps, BC setup +35.8 ps (``make
    pnr VARIANT=slc2 PNR_BLOCKS=mshr``). Port copies of the error event
    flops, placed near their pins, would be the fix for setup.
  - ``data``, ``wb``, ``tagpipe`` and the slice glue of slc2, every other
    slc8 block and the assembled slc2 slice have not been laid out on this
    RTL. ``data`` last ran before the flight register. Its D stage (group
    read register through the 4:1 select and SECDED decode to the response
    code register) takes 931 ps in slc2 before placement, about 1.4 ns
    with the wire from its earlier placement.
  - ``make gate`` runs the top-level tests on the slice netlist of
    ``make synth-slice`` only, because the layout assembles the slice from
    unit abstracts and writes no flat routed slice netlist. The check from
    X on a routed unit (``GATE_BLOCK``) has run on no routed netlist of
    this RTL.

Weaknesses found
----------------

- The walker pass spacing test reaches its case (a walk step of set 0 that
  commits more than 64 cycles after its offer, a figure kept only as its
  reach threshold) in slc8 at seeds 1 to 8 and
  11 (Test plan, Flush release and walker tests), but at seed 4 the longest
  lag was 73 cycles, so a change of the issue order at T0 could make it fail
  its own reach check.
- The tag pipeline's launch set and way bits and the commit record's port
  field (which also drives ``ack_o``) share their flops with internal loads.
  They meet their budgets before placement, and are the first outputs to
  duplicate if a layout misses on them.
- Synthesis merges a port copy of a flop back into its original unless both
  carry ``(* keep *)`` (the registers' copy of the active table is held
  inverted instead). Only the boundary check shows a copy that was merged.
- Each port response queue of a slice keeps one spare entry for MSHR and
  write-back beats, so MSHR and forwarded beats from one slice to one port
  cannot go back to back. A port whose reads spread over the slices still
  reaches its full rate, 32.0 B/cycle in slc8 and 16.0 in slc2 for
  forwards (``perf_forward_bw``), and 32.0 and 15.7 for fills
  (``perf_fill_bw``, where the one slc2 memory port carries the same 16 B
  per cycle as a request port). The rate from one slice to one port is not
  measured. A read parks when its slice has more than two forwards queued,
  so the test keeps at most three reads open per slice, and that cap sets
  its one-slice figure (9.1 B/cycle in slc8, 8.0 in slc2) rather than the
  spare entry.
- The reference model takes a write-back entry's release bound from its
  forward generations, which have no cycle bound visible at the ports, so
  the bound is exact only for entries without forwards. The specification
  gaps the model met are listed in the Test plan (Open questions).
- The revisit list bound of the flush engine holds only while at most 10
  sets are in the flush at once, which the maintenance bench reaches with a
  model tag pipeline of 8 stages. Whether the real pipeline ever reaches it
  has not been measured.
- Write hits from every port reach 115.5 B/cycle of the 128 B/cycle of the
  slc8 ports (``perf_write_bw``, 28.5 to 29.1 per port), and 32.0 of 32 in
  slc2. The specification sets no write target. A port keeps at most 16
  bursts in its write burst table, from the split to the B handshake
  (Request port), and a full slc8 port needs one 64 B burst every two
  cycles, so the table allows full rate only if a write takes at most 32
  cycles from split to B. In this stream a write takes 36.8 cycles on
  average from AW to B (32.5 in slc2, whose ports need a burst only every
  four cycles), and 16 bursts in that time allow about 28 B/cycle per
  port, close to what was measured. The table is therefore the likely
  limit, which we have not confirmed with a larger table.
  Write-backs, whose credits from the memory ports now return a cycle
  later, leave at one beat per cycle per memory port
  (``perf_writeback_bw``, 64.00 B/cycle in slc8 and 16.00 in slc2, with B
  after 8 cycles).
- ``slc_data_info`` keeps 16 x 46 bits on a 32 x 46 regfile macro, which
  costs more silicon than its flops would (design review A6), and the replay
  payload (16 x 13 bits) sits on a macro for the same size. Both were kept on
  macros because flops would add several hundred cells.

Flow
----

- ``dv/top/tb_model_pkg.sv`` is not checked by the formatter, because
  Verible cannot parse a select on a function result in it. ``make lint``
  prints it as not checked.
