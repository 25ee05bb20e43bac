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

- Coverage (``make coverage``) runs outside CI, because its last run of
  both variants took about 100 minutes. That run covered every test of both
  variants on the RTL of this release (Test plan, Coverage).

Missed targets
--------------

- Slice area: ``make synth-slice VARIANT=slc8`` maps ``slc_slice`` to
  89,153 cells, of which 217 are macros, so 88,936 cells of logic against
  the target of 60,000, and the slc2 slice (``make synth-slice
  VARIANT=slc2``) holds 83,905. The best figure was 75,643 after three
  passes (168,006 before them), before the data array was split into bank
  groups; the four groups add 12,696 cells, and the RTL fixes for the unit
  layouts (the MSHR fill register, the data merge stage, the flush offer
  registers) a further 1,703. The per-unit table, with the groups on their
  own line, and for each unit over its budget what would remove the rest,
  are in the Synthesis notes (Slice area budget).
- Layout: ``make pnr`` lays out each variant unit by unit (Synthesis,
  Layout). One block passes, so the release is not made. The port delays
  are now timed from the clock's arrival at one of the unit's flops, so
  that they follow the clock tree at each corner, and the glue to MSHR and
  glue to write-back wires are budgeted at their floorplan lengths (300 ps
  and 670 ps). The runs on the current RTL, all slc2:

  - ``part`` with csr passes: 17,527 cells, 2,391 um2, routed, no DRC
    violation, setup slack +1.6 ps at WC and +85.9 ps at BC, hold +24.6 ps
    and +15.9 ps (``make pnr VARIANT=slc2 PNR_BLOCKS=part``). Its first run,
    before the port delays followed the clock tree, had -86.1 ps of hold
    at BC on flop outputs.
  - ``mem`` misses after two runs: routed, no DRC violation, 19,302 cells,
    3 macros, 3,484 um2, setup -7.1 ps at WC and +78.7 ps at BC, hold
    +33.3 ps and +16.0 ps (``make pnr VARIANT=slc2 PNR_BLOCKS=mem``). The
    only failing paths are flop outputs such as ``fill_o``: the launch
    flop's clock to output and the output buffer take about 165 ps, against
    the 160 ps the SDC gives a flop output. Its first run, on the former
    port delays, met setup (+13.3 ps at WC) and missed hold at BC
    (-59.3 ps). Output flops placed at the pins, or a flop budget that
    holds the output buffer, would close it.
  - the slice glue misses on its first run: routed, no DRC violation,
    13,577 cells, 14 macros, 3,898 um2, setup -911.0 ps at WC and
    -782.4 ps at BC, hold +35.1 ps and +15.9 ps (``make pnr VARIANT=slc2
    PNR_BLOCKS=glue``). The failing path is ``wb_rsp_valid_i`` through the
    response arbiter to ``wb_rsp_ready_o`` within the cycle, which now
    carries the 670 ps glue to write-back wire twice. A landing register for
    the write-back response in the glue, with its ready from a flop, would
    remove it. ``wb`` and ``port`` were started again and stopped before
    routing to leave the machine to the tests.

  Earlier runs of the other slc2 blocks:

  - ``port`` (before the SDC gave the far side of the AXI inputs a third of
    the period instead of two thirds): -378 ps of setup slack at WC after
    global routing, from the AR fields through the burst split into the
    read issue queue. Detailed routing was stopped by the machine running
    out of memory (9.5 GB beside test builds).
  - ``xbar``: the first run stopped at pin placement (3,372 pins on too
    small a die), the second reached -846 ps at WC after global routing,
    from ``slice_rsp_valid_i`` through the response arbiter to
    ``slice_rsp_ready_o`` (total -58.6 ns), with hold met. Detailed routing
    ran out of memory (7.8 GB). The crossbar now takes the response, ack
    and write readies from flops of landing entries that hold only a
    transfer that lost its arbiter, with no added cycle and the same
    fairness bounds, and is split into ``slc_xbar_req`` and ``slc_xbar_rsp``
    (Crossbar and memory ports, Crossbar). Neither half has been laid out.
  - ``tagpipe``: -749 ps at placement on the T0 readies (``req_ready_o``,
    ``maint_ready_o``, ``install_ready_o``, ``rcw_ready_o``), which come
    from the T0 arbitration within the cycle, -345 ps into the replay
    queue's offer register, -310 ps into the T3 set words and -230 ps on
    the wide ``commit_o`` flop outputs. After clock tree synthesis the
    readies were at -1,082 ps. Closing it needs the readies registered, or
    taken as credits by the glue. Stopped before detailed routing.
  - ``mshr``, ``wb`` and ``data`` ran before the RTL changes that their
    failing paths asked for: the MSHRs now register the fill beat, so the
    fill valid no longer becomes the merge ready (was -644 ps), the
    write-back unit reads its send beats from registers, so ``wb_ready_i``
    no longer reaches the line buffer address (was -219 ps routed, with
    -18 ps of hold, and the units now repair hold with a 20 ps margin),
    and the data unit merges a partial write in a stage of its own behind
    S1 (the decode to write path was -2,068 ps placed before the decode
    stage). The data unit's other path, the S0 issue decision crossing the
    die to the group access registers (-2,162 ps placed), remains. A
    central register before the flight fixes it, keeps the unloaded
    read-hit latency at 16 cycles and the beat rate, but adds a cycle to
    a loaded read's first beat, and was not taken yet. None of the three
    has been laid out again.
  - No slc8 block has been run (each has a configuration and a floorplan
    checked for rowless channels), nor the assembled slc2 slice. The slc8
    crossbar synthesizes to 92,647 cells, past what one run on this machine
    routes. Its halves come to 47,699 (``slc_xbar_req``) and 48,044
    (``slc_xbar_rsp``) when each is synthesized alone. The landing entries
    add 10,404 flops with their selects, and the wire stages have lost their
    load enables. These counts come from the flow's synthesis step with the
    slc8 crossbar settings, as ``make pnr VARIANT=slc8 PNR_BLOCKS=xbar
    PNR_STEP=synth`` runs it (80,162 cells on the RTL before the change).
    The halves have no port budgets in the unit SDC yet, so their runs used
    the crossbar's budgets with every ready and every slice and port output
    leaving a flop.
  - ``make gate`` runs the top-level tests on the slice netlist of
    ``make synth-slice`` only, because the layout assembles the slice from
    unit abstracts and writes no flat routed slice netlist. In slc8 the
    smoke and random tests have not run on that netlist yet. The check from
    X on a routed unit (``GATE_BLOCK``) has run on the slc2 port up to its
    clock tree netlist, because its routing had not finished, and on no
    slc8 block.

Weaknesses found
----------------

- The walker pass spacing test reaches its case (a walk step of set 0 that
  commits more than 64 cycles after its offer) in slc8 at seeds 1 to 8 and
  11 (Test plan, Flush release and walker tests), but at seed 4 the longest
  lag was 73 cycles, so a change of the issue order at T0 could make it fail
  its own reach check.
- The reference model allows 64 cycles between a WALK_CFG write and the
  walk step that uses it, and treats a write-back entry as possibly busy for
  64 cycles after its B response. A walk step can now wait over 100 cycles
  at T0, and a kept entry lasts until its owner commits, so heavy traffic
  could raise a false model error. None showed in any run. Both rules are
  stated exactly (Maintenance, Walker, and MSHRs and write-back entries,
  Write-back entries and Kept entry), so the windows can be replaced by
  checks on when a walk step is offered and when an entry is released.
- The write-back entry's free time after a B response can now reach about
  72 cycles without backpressure, because an entry that took a forward
  waits for the older forward generation to empty. That is past the
  model's 64-cycle window above, and no run has hit it. The epoch checks
  use a third window of the same kind, 64 cycles from an op's T3 read to
  its commit, while T4 can be held by the data op queue.
- The flush engine's revisit list holds 32 sets. A count of what can be in
  it at once (up to 8 steps in flight, the waiting set and 24 marked
  MSHRs) gives 33. ``revisit_room_a`` has never fired, but the bound in
  the Maintenance notes is not proved.
- Paths that the unit layouts will meet next, found by synthesis with the
  unit SDC: ``slc_wb``'s ``spare_o`` depends on ``keep_end_i`` within the
  cycle, a path from the tag pipeline through the write-back unit and back
  (about -480 ps at floorplan). ``slc_mshr``'s ``mshr_marked_o`` runs from
  the mark RAM through the range compare to the output, and ``commit_i``
  reaches ``install_o`` and ``free_index_o`` within the cycle.
- ``slc_mshr``'s ``inst_rd_ready_o`` still passes ``merge_valid_i`` on within
  the cycle. The data unit never requests an install read while a merge beat
  is landed, so the MSHRs can drop that term.
- The data unit's D stage now holds the wire from the groups, the 4:1 select
  and the SECDED decode (about 1.4 ns estimated from the placed unit). It has
  not been laid out.
- ``slc_data_info`` keeps 16 x 46 bits on a 32 x 46 regfile macro, which
  costs more silicon than its flops would (design review A6), and the replay
  payload (16 x 13 bits) sits on a macro for the same size. Both were kept on
  macros because flops would add several hundred cells.

Flow
----

- ``dv/top/tb_model_pkg.sv`` is not checked by the formatter, because
  Verible cannot parse a select on a function result in it. ``make lint``
  prints it as not checked.
