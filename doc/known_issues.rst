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

- ``top_walk_rewrite_hit_latency``: while walk steps rewrite correctable
  tag errors planted before each pass, read hits of their own sets take up
  to 19 cycles and read hits of other sets up to 18, in both variants (seed
  11). The set write costs no cycle, but a walk step spends a cycle in T3
  per bad way, the op behind it, held in T2, reads its set again, and a read
  of the same set also corrects the error itself (Weaknesses found).
  Restamping walk steps cost no cycle (``top_walk_write_hit_latency``, 16
  cycles).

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
  groups), the tag pipeline (1,140) and the request queues (1,022). The best figure was 75,644
  after three passes (168,006 before them), before the data array was split
  into bank groups. The per-unit table, with the groups on their own line,
  and for each unit over its budget what would remove the rest, are in the
  Synthesis notes (Slice area budget).
- Layout: ``make pnr`` lays out each variant unit by unit (Synthesis,
  Layout). Every block of both variants passes the boundary check before
  placement (``make pnr-check``), but the release is not made, because not
  every block passes its layout. Every output has a minimum delay of -40 ps,
  so hold is checked at the outputs, and a block whose power grid check
  finds a supply not connected fails. With these constraints
  (``make pnr VARIANT=<variant> PNR_BLOCKS=<block>``):

  - slc8, the plain ``make pnr``: ``mem`` passes (WC setup +32.3 ps, BC
    hold +17.5 ps, commit c77549c), and ``wb`` (+5.7 ps, +7.1 ps, commit
    64adbe5) and ``part`` (commit 4ae8ddc) passed on the current RTL of
    those blocks. The glue misses by -6.2 ps at WC setup on ``rd_rsp_o``,
    where the hold buffers for the -40 ps minimum output delay and the
    200 ps flop figure leave a window of about 30 ps. The data unit misses
    by -1,124.3 ps after clock tree synthesis (-1,771.2 ps after placement)
    from its group select register through the 4:1 select and the SECDED
    decode to the response code, so its decode stage needs one more split,
    which costs a cycle of the 16-cycle read-hit latency unless another
    stage gives one back. Because of it the data unit has no abstract and
    the slice cannot be assembled. ``xbar_req`` was stopped in detailed
    routing for want of memory, and ``mshr``, ``tagpipe``, ``xbar_rsp`` and
    ``port`` were not run again on this tree (Synthesis, Layout results).
    A trial of ``mshr`` with a changed floorplan ended at -3.7 ps, and one
    of the tag pipeline with its partition tables registered at T3 was at
    -51.6 ps after global routing, with no congestion. Neither is in this
    tree.

  - ``part`` (slc8, commit 4ae8ddc), the slice glue, ``wb`` and ``mem``
    (slc2, commit 3a7032d) and ``xbar`` (slc2, commit ef6bd15) pass:
    routed, no DRC violation, both supplies connected, worst WC setup
    +10.4 ps, +7.3 ps, +6.4 ps, +14.3 ps and +27.3 ps, worst BC hold
    +16.1 ps, +3.2 ps, +7.6 ps, +9.3 ps and +17.6 ps, of which the outputs'
    +19.5 ps, +17.9 ps, +17.4 ps, +18.7 ps and +17.6 ps.
  - ``mshr`` and ``port`` (slc2, commit 3a7032d) were stopped in detailed
    routing. After global routing ``mshr`` missed by -29.8 ps at WC setup on
    ``err_evt_o``, whose valid flop synthesis shares with the two kind bits
    that always equal it, so one flop drives three output pins (driving the
    kind bits as constants would fix it). Its previous run, on commit
    3ccd75c with the 165 ps flop figure and the old minimum output delay,
    missed by -69.0 ps on the same output and by -2.1 ps at BC hold into
    the target RAM. ``port`` missed by -1.7 ps inside the
    block, in the read reorder buffer. It last passed on commit 587c25a,
    before its outputs left registers.
  - ``tagpipe`` (slc2, commit 05abeac) stopped in global routing with
    congestion after 70 minutes (``GRT-0116``, 93 overflows, 17 on M4 and
    76 on M6). After clock tree synthesis it missed by -324.9 ps at WC
    setup (TNS -2,132.7 ps) from ``tables_i`` through the T3 lookup into
    the lookup record. Its run on commit cf0fa1c stopped the same way (30
    overflows, -379.6 ps). Taking the partition tables into a register at
    the tag pipeline would cut the path, and the commit order rule of the
    Test plan would then have to allow the tables' view one more cycle of
    lag. More room between the macro columns would remove the overflows.
    Its netlist of commit bab0605 passes the boundary check with +64.9 ps
    (slc2) and +56.7 ps (slc8).
  - ``data`` (slc2) has not been laid out since commit cf0fa1c, when it was
    stopped after clock tree synthesis at -1,084.1 ps WC setup (-1,830.1 ps
    after placement), from the decode stage's select register through the
    syndrome tree and the correction to the poison flags, about 2.7 ns on
    its 900 x 720 um die. The decode stage needs a further split between
    the select and the correction, with its logic near the groups, which
    costs a cycle of read-hit latency unless the T4 launch wins it back. Its
    floorplan passes the power grid check in both variants (``make pnr
    VARIANT=slc2 PNR_BLOCKS=data PNR_STEP=floorplan``).
  - ``part`` (slc2) passed only on older RTL and constraints, and every
    slc8 block but ``part`` and the assembled slc2 slice have not been laid
    out on this RTL. The slice needs the abstracts of all five slice units.
  - ``make gate`` runs the top-level tests on the slice netlist of
    ``make synth-slice`` only, because the layout assembles the slice from
    unit abstracts and writes no flat routed slice netlist. The check from
    X passed on the routed netlists of the five blocks that pass (``make
    gate VARIANT=slc2 GATE_BLOCK=glue``, and ``wb``, ``mem``, ``xbar`` and
    ``VARIANT=slc8 GATE_BLOCK=part``), 8 of 8 checks each.
- Memory bandwidth: under a miss stream the memory ports carry 63.0 B/cycle
  in slc8 against one beat per cycle per port each way, 64 B/cycle, and
  15.9 B/cycle in slc2 against 16 (``perf_mem_bw``, ``make test
  VARIANT=slc8 SEED=11``). What loses the remaining beats was not traced.

Weaknesses found
----------------

- A walk step whose set has a tag error delays the ops behind it: it spends
  one cycle in T3 per bad way, and an op held in T2 meanwhile reads its set
  again, so an unloaded read hit right behind it takes 2 to 4 more cycles.
  The read-hit latency of 16 cycles is measured with no tag error (Tag
  pipeline, Hazards and holds). The case fails
  ``top_walk_rewrite_hit_latency`` (Failing tests).
- A scrub or rewrite that repairs a beat still refuses the T4 launch while
  its write is in M in the cycle before the launch, because that write
  loads the group registers in the launch cycle. A read hit that commits 8
  or 9 cycles after such a scrub takes the loaded path. This was found by
  working cycles through the launch rules. Only a scrub that finds an error
  writes, and no test plants one under the latency measurement.
- A launched read that meets the row of an older rewrite beat in G, D, S1,
  M or W is quiet and leaves the report to the rewrite. If the rewrite read
  the row clean and a word fails between its read and the launched read,
  that error is neither logged nor repaired by this read, only by the next
  read or scrub of the row. This was found by reasoning and is not tested.
- The rewrite hold counts reads at T0 that may then miss or wait, so a
  scrub can be held for up to seven cycles with no launch behind it.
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
  forwards (``perf_forward_bw``), and 32.0 and 15.8 for fills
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
