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
  87,450 cells, of which 217 are macros, so 87,233 cells of logic against
  the target of 60,000, and the slc2 slice (``make synth-slice
  VARIANT=slc2``) holds 82,072. The best figure was 75,643 after three
  passes (168,006 before them), before the data array was split into bank
  groups; the four groups add 12,696 cells. The per-unit table, with the
  groups on their own line, and for each unit over its budget what would
  remove the rest, are in the Synthesis notes (Slice area budget). The cuts
  that cost no figure have not been applied yet.
- Timing of the slc2 slice alone: ``make synth-slice VARIANT=slc2`` misses
  1667 ps by 26 ps over 3 endpoints, from the tag store's T3 set entries to
  the flush engine's sweep register. The whole designs meet it
  (``make synth VARIANT=slc8`` +90 ps, ``VARIANT=slc2`` +127 ps), and so
  does the slc8 slice alone (+8 ps).
- Layout: ``make pnr`` now lays out each variant unit by unit (Synthesis,
  Layout). No block passes yet, so the release is not made.

  - ``make pnr VARIANT=slc2 PNR_BLOCKS=wb``: routed with no DRC violation,
    but -219 ps of setup slack at WC (``wb_ready_i`` from the memory port
    into the line buffer address) and -18 ps of hold slack at BC.
  - ``make pnr VARIANT=slc2 PNR_BLOCKS=mshr``: -644 ps of setup slack at WC
    after global routing (total -67,899 ps). The memory port's fill valid
    becomes the MSHR ready, which the data sequencer issues on within the
    same cycle, so no budget fits that chain; a register on the fill valid
    or the ready in ``slc_mshr`` would be needed. Detailed routing was
    stopped by the machine running out of memory (9.6 GB peak beside other
    runs), so there is no DRC count.
  - ``make pnr VARIANT=slc2 PNR_BLOCKS=data`` on the central access flops
    (before the bank groups) placed with -3,382 ps at WC, which is the wire
    measurement that set the decode stage (Synthesis, Data array wires).
    With the bank groups and the launch, before the decode stage, placement
    (``PNR_STEP=place``) left -2,162 ps into the group access registers
    (the S0 issue decision crossing the die) and -2,068 ps from the group
    read registers through decode and merge to the write stage. The decode
    stage removes about 650 ps of the second path. Neither has been routed,
    and closing the unit needs the S0 decision registered before its flight
    and S1 split, which would cost read-hit latency that the 16-cycle limit
    does not leave.
  - xbar, mem, port, part with csr, tagpipe and the slice glue have not been
    run, nor any slc8 block, nor the assembled slc2 slice.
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
- ``slc_data_info`` keeps 8 x 46 bits on a 32 x 46 regfile macro, which
  costs more silicon than its flops would (design review A6), and the replay
  payload (16 x 13 bits) sits on a macro for the same size. Both were kept on
  macros because flops would add several hundred cells.
- The four bank group reset leaves are in ``slc_slice``, beside the slice
  logic's leaf, not inside the data unit's groups. A flat slice layout
  places them by their loads, but the unit-by-unit layout places them in
  the slice glue, so the group reset nets cross from the glue to the data
  unit.
- The assembled slc2 slice for layout (``syn/pnr/wrap/slc_slice_units.sv``)
  repeats the connections of ``slc_slice`` with the glue as one block. Making
  the glue an RTL module of its own, instantiated by ``slc_slice``, would let
  the assembly use ``slc_slice`` itself.
- The ports added for the flush wait (``slc_maint``, ``slc_wb`` and
  ``slc_tagpipe``) have no budget in the unit SDC yet, and the layout-only
  wrappers of the slice glue and the assembled slice do not connect them.
  The SDC stops on a port without a budget, so the wb, tagpipe and glue
  layouts would stop at their first timing step on the current RTL until
  both are brought up to date. The wb figures above are from the RTL
  before the flush wait.

Flow
----

- ``dv/top/tb_model_pkg.sv`` is not checked by the formatter, because
  Verible cannot parse a select on a function result in it. ``make lint``
  prints it as not checked.
- CI misses its half-hour aim: ``.ci/run`` on 8 cores took about 53 minutes
  (3,161 s, 1,462 s of it the mutants), most of it the C++ compilation of
  the top-level testbench once per variant, the unit bench builds of the
  mutant copies and the ``eqy`` proofs of the equivalent survivors.
