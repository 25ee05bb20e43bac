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
- ``top_stress_long_waits`` (both variants): it runs with no model error,
  but its stimulus does not reach the long cases it was written for. The
  longest walk step wait at T0 at seed 11 is 74 cycles in slc8 (57 in slc2)
  against more than 100 wanted, T3 to commit 24 (16) against more than 64,
  and a park on a write-back entry 17 cycles after its B response against
  more than 64. The request ports reserve a return slot for every read, so
  a held RREADY never backs up the data op queue, and another way to hold
  T4 is needed.
- ``top_stress_mix`` (slc8): at seed 11 its stimulus no longer reaches a
  failed fill that is dropped (``OUT_INSTALL_DROP``), one of its cover
  checks, since the boundary registers moved the timing of fills and
  installs. It made no data or model error.

Features not yet built
----------------------

- Coverage (``make coverage``) runs outside CI, because its last run of
  both variants took about 100 minutes. That run covered every test of both
  variants on commit 1093fae, before the block boundary changes, and has
  not been repeated on this RTL (Test plan, Coverage).
- Registered block boundaries: the tag pipeline's T0 landings (readies
  from flops), its resource tracking (the MSHR and write-back free vectors
  and the kept entry held in the tag pipeline, design review D4), the
  registered replay offer, T3 set words and commit record, and the matching
  MSHR and write-back changes (registered CAM answer, install request,
  marks and releases) are not in this RTL. They pass their unit benches
  and the MSHR proofs, but together with the rest of the boundary RTL they
  still fail ``smoke_basic``, ``smoke_random``, ``top_one_set``,
  ``top_reset`` and ``top_stress_wb`` in slc2, and one rule between them is
  open: a release pulse in the cycle of a merge or forward commit into the
  same entry must not return the entry to the free vector. Until they are
  in, the unit SDC's budgets name their new ports, so the boundary check
  and the layout of ``tagpipe``, ``mshr`` and ``wb`` fail at the SDC.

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
- Boundary check: ``make pnr-check VARIANT=slc2`` on this RTL passes
  ``mem`` (+25.2 ps) and ``part`` (+8.8 ps), and finds no input that
  reaches an output of the same block within the cycle in any block it
  could check. Setup against the port budgets before placement still
  misses at WC in ``data`` (-161.7 ps, the merge landing head through its
  select to ``merge_o``; -99.4 ps on ``rcw_o``), ``xbar`` (-118.1 ps, the
  read queue count to ``port_rd_ready_o``), ``port`` (-99.4 ps, the issue
  queue head to ``rd_req_o``; -53.0 ps from the line RAM to ``wr_o``) and
  the slice glue (-391.9 ps, ``wb_rsp_i`` after its 670 ps wire into the
  response RAM's write address). Each output there has a queue head or a
  RAM read port and a select behind its flop, where the 165 ps flop
  figure leaves no room. slc8 has not been checked on this RTL.
- Layout: ``make pnr`` lays out each variant unit by unit (Synthesis,
  Layout). The release is not made, because only one block of one variant
  has passed on this RTL:

  - ``port`` (slc2) passes: 32,480 cells, 12 macros, 6,542 um2, routed, no
    DRC violation, setup slack +23.3 ps at WC and +252.4 ps at BC, hold
    +36.5 ps and +0.6 ps (``make pnr VARIANT=slc2 PNR_BLOCKS=port``). It
    ran on this RTL's port with the unit SDC before the flop output figure
    went from 160 to 165 ps, under which the boundary check above gives it
    -99.4 ps before placement. Its run before the change to the read
    return buffer's start arbiter reached -26.6 ps at WC after global
    routing, from ``rd_rsp_i`` into the arbiter pointer.
  - ``part`` with csr (slc2) passed on the RTL before the registers took
    over the flush busy state (WC setup +1.6 ps, BC hold +15.9 ps) and has
    not been laid out again.
  - ``mem`` (slc2) missed by -7.1 ps at WC after two runs, on flop
    outputs whose clock to output and output buffer took about 165 ps
    against the 160 ps budget. Its outputs now leave flops that drive only
    their port, and the SDC gives a flop output 165 ps, but it has not been
    laid out again.
  - The slice glue (slc2) missed by -911 ps at WC on ``wb_rsp_valid_i``
    through the response arbiter to ``wb_rsp_ready_o``. That ready now
    comes from a landing flop, but the glue has not been laid out again
    and still fails the boundary check above.
  - ``xbar`` (slc2) reached -846 ps after global routing on the response
    ready, which now comes from a landing flop. It has not been laid out
    again. The slc8 crossbar synthesizes to 92,647 cells (80,162 before
    the landings), and its two halves, which ``make pnr`` lays out as
    separate blocks, to 47,699 (``slc_xbar_req``) and 48,044
    (``slc_xbar_rsp``), both still past the 40,000 cells that one run on
    this machine routes. The landing entries add 10,404 flops with their
    selects, more than the load enables saved. Narrower landings, or a
    split into four switches, would be needed.
  - ``data`` last ran before the flight register (-2,162 ps placed on the
    S0 decision to the group access registers). Its D stage now holds the
    wire from the groups, the 4:1 select and the SECDED decode, about
    1.4 ns estimated from that placement. ``tagpipe``, ``mshr`` and ``wb``
    wait for the boundary RTL above.
  - No slc8 block and no assembled slc2 slice has been laid out.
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
- ``slc_mshr``'s ``inst_rd_ready_o`` still passes ``merge_valid_i`` on within
  the cycle. The data unit never requests an install read while a merge beat
  is landed, so the MSHRs can drop that term.
- The reference model takes a write-back entry's release bound from its
  forward generations, which have no cycle bound visible at the ports, so
  the bound is exact only for entries without forwards. The specification
  gaps the model met are listed in the Test plan (Open questions).
- The revisit list bound of the flush engine holds only while at most 10
  sets are in the flush at once, which the maintenance bench reaches with a
  model tag pipeline of 8 stages. Whether the real pipeline ever reaches it
  has not been measured.
- The memory ports' write credits to the slices now return a cycle later.
  Write bandwidth has not been measured since.
- ``slc_data_info`` keeps 16 x 46 bits on a 32 x 46 regfile macro, which
  costs more silicon than its flops would (design review A6), and the replay
  payload (16 x 13 bits) sits on a macro for the same size. Both were kept on
  macros because flops would add several hundred cells.

Flow
----

- ``dv/top/tb_model_pkg.sv`` is not checked by the formatter, because
  Verible cannot parse a select on a function result in it. ``make lint``
  prints it as not checked.
