Mutation testing
================

We measure how well the unit tests catch real faults by breaking the RTL on
purpose. Each mutant is a deliberate test bug: one line of RTL changed by one
operator. It is applied only to a copy of the design under
``build/mutants/<id>/`` and run against the unit test that should catch it.
Mutants are never applied to ``rtl/`` and are not switches, options or modes
of the product.

The set was drawn as 30 mutants (m01 to m30), 15 in control logic and 15 in
datapath logic, on lines drawn once across every unit. The table in
``dv/mutants/mutants.tsv`` holds each mutant's line, old text, new text and
test. It was committed before any mutant was run. It now holds 31 rows, 16
in control and 15 in datapath logic, and ``make mutants`` runs all of them
in CI.

Table history
-------------

No row's fault (operator, old text and new text) has been rewritten, except
that m01 came back on a new line, as told below. Rows were changed as
follows.

- Left, killed in their last run, because their line left its file: m12
  (the tag pipeline's issue logic, rewritten for walk and flush steps), m07
  (the replay queue's busy bit at park, when the replay queue's state moved
  into next-state logic), m08 (the data unit's op queue count at reset,
  when the op queue moved into a module of its own), and m06, m09, m11,
  m15, m21, m24, m26 and m32, when the MSHR, the data unit and the tag
  pipeline were split into modules and the exclusive monitor was rewritten.
  These rows were not put back.
- Left as a survivor and came back: m01 survived the first run and was
  waived on an argument, with an ``eqy`` proof that did not finish. It left
  as line gone when the set write moved into a continuous assignment,
  although its logic was still in the design. It is back with its first
  operator and kind, on the line that now holds the same condition,
  ``assign set_write = commit_fire && decision.set_write;`` in
  ``rtl/slice/slc_tagpipe.sv``. It was first drawn on
  ``if (commit_fire && decision.set_write) begin``, the load enable of the
  set-write address and entries. Those registers now load in every cycle,
  and the condition is the tag array's write enable and address select, so
  the fault is stronger here than on its first line: the first line's fault
  only added loads, which the design now makes anyway. A draw would call the
  new line datapath, because it has no branch; the row keeps its first kind.
- Moved and found again: the kept write-back entry, the T4 launch and the
  staged reset added lines to ``slc_tagpipe.sv``, ``slc_tagpipe_decide.sv``,
  ``slc_maint.sv``, ``slc_wb.sv``, ``slc_csr.sv``, ``slc_part.sv`` and
  ``slc_port.sv``. Every row's old text is still held by as many lines of
  its file as the table records, and the line that the run takes still
  holds the logic that was drawn, so no row was carried and none left. The
  lines of m01, m04, m14, m16, m17, m18, m20, m22, m27, m28, m29, m30, m33,
  m34, m38, m39 and m40 moved, and the results below give their new line
  numbers. Two rows sit in changed logic. In ``slc_csr.sv`` the response
  register of m18 now also loads in every wait state, and in ``slc_wb.sv``
  the kept entry leaves the busy bit that guards m40 as it was, so both
  proofs still hold.
- Redrawn: two refill draws (``draw.py --refill 30``) added rows on lines
  that no row named yet, m31 to m34 (four in control logic) after m01, m07,
  m08 and m12 left, and m35 to m42 (five in control and three in datapath
  logic) after the eight lines of the split left.
- Test column narrowed: in the run on the decay and flush design, 24 rows,
  all killed in the run before, had their test pattern narrowed from the
  tests chosen by the rule below (for example ``slice_*``) to one or a few
  of the tests that had killed them (``slice_smoke``), to shorten the run.
  Of the rows in the table, m02, m03, m05, m10, m13, m14, m16, m17, m20,
  m22, m23, m25, m27, m29 and m30 carry a narrowed pattern. A narrowed
  pattern is part of the wider one, so a kill on it is also a kill on the
  wider one. Every other row names the tests that the rule chose when the
  row was drawn.
- Survivors: the first run left m01, m04, m10, m13, m15, m18, m19, m27 and
  m28. New checks killed m10, m13, m15 and m27, ``eqy`` proved m04, m18 and
  m19 equivalent, and m01 and m28 were waived. m28 is now killed by
  ``tagpipe_init``, which checks that initialization clears every PLRU word.
  In the first run after the second refill, m30, m37, m40 and m42 survived.
  The tag pipeline testbench now checks that an op parked on an MSHR replays
  only after that MSHR's release, and the MSHR testbench commits parks on
  open entries and checks that a named entry's release is held; each kills
  its mutant. m40 and m42 change the reset value of a register that is
  loaded before it is read; they were waived and are now proved equivalent.
  No row is waived.

Drawing the lines
-----------------

``dv/mutants/draw.py`` collects the drawable lines and draws them with
``shuf -n 15 --random-source=dv/mutants/random_source.bin``, once for the
control pool and once for the datapath pool. The random source is a fixed,
committed file, so the draw can be repeated and checked. A refill draw uses
the same source and pools, leaves out the lines and texts that rows already
name, and draws only as many rows of each kind as the table lacks.

A line is drawable when it is logic of a unit that ships:

- it is in a ``.sv`` file of ``rtl/common``, ``rtl/port``, ``rtl/xbar``,
  ``rtl/slice``, ``rtl/mem``, ``rtl/part`` or ``rtl/csr`` that the slc8 or
  slc2 file list reads;
- the file is not a package, a behavioral RAM model (``slc_ram_sp``,
  ``slc_ram_1r1w``) or a simulation checker (``*_check.sv``);
- the line is not under ``ifndef SYNTHESIS``, and is not a declaration, an
  assertion or cover macro, a loop header, a reset branch header
  (``if (!rst_ni)``) or a line with a system task or a string;
- one operator of the fixed list below applies to it.

A line is control logic when it holds a branch condition (``if`` or ``case``)
or when the signal it drives is named as control: valid, ready, state, count,
credit, pointer, grant, request, hit, park, wake, free, done, select, enable,
push, pop and similar words, also at either end of a name part (``wready``,
``awvalid``). Every other line is datapath logic.

Operators
---------

A drawn line takes the first operator of the list that matches its code, at
the first match. Arithmetic and bitwise operators inside square brackets are
skipped, so that index and width expressions keep their meaning and the
mutant builds.

.. list-table::
   :header-rows: 1

   * - Operator
     - Old
     - New
   * - eq-to-ne
     - ``==``
     - ``!=``
   * - ne-to-eq
     - ``!=``
     - ``==``
   * - and-to-or
     - ``&&``
     - ``||``
   * - or-to-and
     - ``||``
     - ``&&``
   * - lt-to-le
     - ``<``
     - ``<=``
   * - gt-to-ge
     - ``>``
     - ``>=``
   * - drop-not
     - ``!``
     - (removed)
   * - one-to-zero
     - ``1'b1``
     - ``1'b0``
   * - zero-to-one
     - ``1'b0``
     - ``1'b1``
   * - plus-to-minus
     - ``+``
     - ``-``
   * - minus-to-plus
     - ``-``
     - ``+``
   * - bitand-to-bitor
     - ``&``
     - ``|``
   * - bitor-to-bitand
     - ``|``
     - ``&``
   * - drop-invert
     - ``~``
     - (removed)
   * - fill-zero-to-one
     - ``'0``
     - ``'1``
   * - fill-one-to-zero
     - ``'1``
     - ``'0``
   * - xor-to-or
     - ``^``
     - ``|``

Choosing the test
-----------------

Each row names the tests that must catch it, as a pattern for the test
runner. These are the tests of the line's own unit whose testbench
elaborates the mutated module. A unit without a testbench of its own (for
example ``slc_repl``, tested inside the tag pipeline testbench) takes the
tests of the smallest unit testbench, counted in modules, that elaborates
the module. A line that no unit testbench reaches names the top-level suite
(``top_*``) and waits for it.

Rules of the table
------------------

- The table is committed before any mutant is run.
- A row leaves the table only when its mutant does not build or its logic
  is gone from the design. When its line is rewritten but the logic stays,
  the row's fault moves to the line that now holds that logic, and the
  history above says so.
- A line that has moved is found again by its exact old text. The table
  records the line's place among the lines of the same text in its file
  (``2/2`` is the second of two), and the run takes that place as long as
  the file still holds the same number of such lines. The run then reports
  the new line number.
- Units whose RTL lands after the draw get rows from a later draw over those
  units only. Later draws only add rows and never draw a unit again.

Running
-------

``make mutants`` runs every row whose test exists. ``make mutants
UNITS="port xbar"`` runs the rows of the named units, which is how a unit's
share joins CI in the landing where its own tests first pass.

For each row, ``dv/mutants/run.sh`` copies ``rtl/`` and ``dv/`` to
``build/mutants/<id>/``, finds the old text on the recorded line or at its
recorded place, replaces it with the new text and runs the named tests there with the test
runner, at the same variant, seed and flags as ``make test``. The same tests
must first pass on the unchanged design, in one run of the test runner in the
work tree itself, before any row counts.

A mutant is killed only when a test fails with a verdict of its own: a
failed check, a failed assertion, ``$fatal`` or the testbench's cycle
watchdog. A build error, a wall-clock time-out or a simulator crash is no
kill. The run then proves every survivor whose note claims equivalence (see
below), prints its counts (rows run, killed, proved equivalent, waived, and
neither) and fails unless every selected row is killed or accounted for, or
if more than two rows of the table are waived.

.. list-table::
   :header-rows: 1

   * - Result
     - Meaning
   * - pending
     - Drawn, not yet run
   * - waits
     - No test matches the row's pattern yet
   * - killed by
     - The listed tests failed with their own verdict
   * - survived
     - Every named test passed with the mutant applied
   * - build-error
     - The mutant does not build, so the row leaves the table
   * - line-gone
     - The old text is no longer in the file. The fault goes on the line that
       now holds its logic, or the row leaves if the logic is gone
   * - no-verdict
     - Time-out or crash, which is no kill
   * - no-baseline
     - The named tests fail on the unchanged design

Survivors
---------

A survivor gets a new test, or it is proved equivalent to the design with
``eqy``. At most two rows of the table are waived. A proof or a waiver is
written in the row's note column, starting with ``equivalent:`` or
``waived:`` and giving the reason. A survivor whose note starts with
``equivalent:`` counts as accounted for only when ``make mutants`` has run
its ``eqy`` job in the same run and the job proved it; the run writes
``proved equivalent by eqy`` or ``eqy proof failed`` into the row's result.
Five rows are proved equivalent (m04, m18, m19, m40 and m42), and no row is
waived.

Equivalence proofs
------------------

``dv/mutants/eqy/prove.sh`` takes row ids. For each row it copies ``rtl/``
twice under ``build/mutants/eqy/<id>/``, places the mutant in the second
copy exactly as ``run.sh`` does, and runs the row's job
``dv/mutants/eqy/<id>.eqy``, which compares the module that holds the line
against the unchanged module. A row is proved only when ``eqy`` proves every
partition. A failed, undecided or timed-out partition leaves the row
unproved.

The jobs of m40 and m42 are set up alike:

- Every input is free in every cycle, and no interface rule is assumed. The
  reset input also stays free after the start.
- Both designs start from their reset state. Registers without a reset and
  RAM contents start from zero in both.
- The sources are read without ``SYNTHESIS`` and without assertions, so each
  RAM wrapper is its behavioral model and assertion-only logic is left out.
  Where the model drives x (no read in the previous cycle), ``eqy`` takes
  the unchanged design's value as don't care.
- ``eqy`` cuts the designs at signals of equal name. The mutated register is
  left unmatched, and the register that guards it (``busy_q`` in m40,
  ``send_valid_q`` in m42) is merged into every partition that reads it, so
  that the two are proved together.
- Each partition is proved by temporal induction (the ``sat`` strategy at
  depth 3), and any partition that induction leaves goes to ``abc pdr``.
  Both give unbounded proofs. In these two jobs induction proved every
  partition.
- The modules have their slc8 parameters (``SLICE_BITS`` of 3, and a 256-bit
  port for ``slc_port_wr``).

.. list-table::
   :header-rows: 1

   * - Id
     - Module
     - Outputs compared
     - Partitions
     - Run time
     - Result
   * - m40
     - ``slc_wb``
     - Every output in every cycle
     - 1,908
     - 65 s
     - Equivalent
   * - m42
     - ``slc_port_wr``
     - Every output in every cycle, except ``wr_o``, which is compared while
       ``wr_valid_o`` is asserted
     - 2,634
     - 100 s
     - Equivalent

``make mutants`` runs the job of every survivor whose note claims
equivalence, with as many ``eqy`` jobs as the machine has cores and the
mutant time limit (``MUTANT_TIMEOUT``, 3,600 s) on each proof. The run times
above are the wall-clock times that ``eqy`` gave in the proof step of
``make mutants VARIANT=slc8 SEED=11``, with eight jobs on an 8-core machine.
In the same step m04 took 132 s, m18 78 s and m19 1 s, 376 s for the five.

In m42, ``wr_o.beat`` is ``send_beat_q`` itself, so it shows the mutated
reset value from reset to the first send, while ``wr_valid_o`` is low. The
same job with ``wr_o`` compared in every cycle fails on that bit alone, in
the reset state. The crossbar takes a write beat only while its valid is
asserted, so the job compares ``wr_o`` through a wrapper
(``dv/mutants/eqy/port_wr_view.sv``) that drives it to zero otherwise. The
job also maps the line buffer to registers, because ``eqy`` would otherwise
compare the buffer's read address in cycles without a read, where it holds
``send_beat_q``.

Results
-------

The table below is rewritten from the mutant table after every run.

.. mutant rows begin

.. list-table::
   :header-rows: 1
   :widths: 4 6 7 18 9 20 20 10 12 12

   * - Id
     - Unit
     - Kind
     - Line
     - Operator
     - Old text
     - New text
     - Test
     - Result
     - Measured by
   * - m01
     - tagpipe
     - control
     - ``rtl/slice/slc_tagpipe.sv:550``
     - and-to-or
     - ``assign set_write = commit_fire && decision.set_write;``
     - ``assign set_write = commit_fire || decision.set_write;``
     - ``tagpipe_*``
     - killed by tagpipe_random_set tagpipe_random_sets tagpipe_o1 tagpipe_o2 tagpipe_o3 tagpipe_l2 tagpipe_l8 tagpipe_excl tagpipe_ecc tagpipe_ecc_multi tagpipe_ecc_shared tagpipe_bandwidth tagpipe_held_t2 tagpipe_ord_o1 tagpipe_ord_o2 tagpipe_ord_o3 tagpipe_ord_l2 tagpipe_targets_full tagpipe_decay_victim tagpipe_decay_off tagpipe_decay_alias tagpipe_decay_stale_hit tagpipe_decay_random tagpipe_walk_scrub tagpipe_walk_priority tagpipe_walk_last tagpipe_flush_clean tagpipe_flush_inv tagpipe_flush_clean_inv tagpipe_flush_range tagpipe_flush_nowb tagpipe_rcw tagpipe_launch tagpipe_keep_flush tagpipe_keep_replay tagpipe_keep_alternate tagpipe_alloc_mshr tagpipe_alloc_wb tagpipe_release_race, line moved to 595 (back in the table: first drawn on rtl/slice/slc_tagpipe.sv:554 as if (commit_fire && decision.set_write) begin, the load enable of the set-write registers, and dropped as line gone when that condition moved into this assignment)
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="tagpipe"``
   * - m02
     - slice
     - control
     - ``rtl/slice/slc_slice_req.sv:121``
     - and-to-or
     - ``assign line_done = wr_valid_i && wr_i.last;``
     - ``assign line_done = wr_valid_i || wr_i.last;``
     - ``slice_smoke``
     - killed by slice_smoke, line moved to 122
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="slice"``
   * - m03
     - slice
     - control
     - ``rtl/slice/slc_slice_req.sv:250``
     - fill-zero-to-one
     - ``rd_credit_o  <= '0;``
     - ``rd_credit_o  <= '1;``
     - ``slice_smoke``
     - killed by slice_smoke, line moved to 281
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="slice"``
   * - m04
     - part
     - control
     - ``rtl/part/slc_part.sv:38``
     - lt-to-le
     - ``end else if (entry.epoch_log2 < EPOCH_LOG2_W'(EPOCH_LOG2_MIN)) begin``
     - ``end else if (entry.epoch_log2 <= EPOCH_LOG2_W'(EPOCH_LOG2_MIN)) begin``
     - ``csr_*``
     - survived, line moved to 50, proved equivalent by eqy (equivalent: an epoch at the minimum is legal and keeps the same value on either branch, proved by dv/mutants/eqy/m04.eqy)
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m05
     - port
     - control
     - ``rtl/port/slc_port_bresp.sv:78``
     - and-to-or
     - ``assign b_fire   = bvalid_o && bready_i;``
     - ``assign b_fire   = bvalid_o || bready_i;``
     - ``port_reset``
     - killed by port_reset, line moved to 84
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="port"``
   * - m10
     - slice
     - control
     - ``rtl/slice/slc_slice_rsp.sv:68``
     - drop-not
     - ``if (other_go) prefer_wb_q <= !other_wb;``
     - ``if (other_go) prefer_wb_q <= other_wb;``
     - ``slice_smoke``
     - killed by slice_smoke, line moved to 172
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="slice"``
   * - m13
     - mshr
     - control
     - ``rtl/slice/slc_mshr_buf.sv:229``
     - zero-to-one
     - ``inst_valid_q <= 1'b0;``
     - ``inst_valid_q <= 1'b1;``
     - ``mshr_random``
     - killed by mshr_random, line moved to 274
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="mshr wb"``
   * - m14
     - tagpipe
     - control
     - ``rtl/slice/slc_tagpipe.sv:372``
     - zero-to-one
     - ``t3_valid_q <= 1'b0;``
     - ``t3_valid_q <= 1'b1;``
     - ``tagpipe_o1``
     - killed by tagpipe_o1, line moved to 415
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="tagpipe"``
   * - m16
     - tagpipe
     - datapath
     - ``rtl/slice/slc_tagpipe_decide.sv:127``
     - drop-not
     - ``result.plru_touch = !excl_fail;``
     - ``result.plru_touch = excl_fail;``
     - ``tagpipe_random_set``
     - killed by tagpipe_random_set, line moved to 151
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="tagpipe"``
   * - m17
     - wb
     - datapath
     - ``rtl/slice/slc_wb.sv:270``
     - one-to-zero
     - ``sent_q[entry] <= 1'b1;``
     - ``sent_q[entry] <= 1'b0;``
     - ``mshr_wb_random``
     - killed by mshr_wb_random, line moved to 572
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="mshr wb"``
   * - m18
     - csr
     - datapath
     - ``rtl/csr/slc_csr.sv:164``
     - fill-zero-to-one
     - ``prdata_q <= '0;``
     - ``prdata_q <= '1;``
     - ``csr_*``
     - survived, line moved to 536, proved equivalent by eqy (equivalent: every APB access follows a setup phase that loads PRDATA, so the reset value is never sampled, proved by dv/mutants/eqy/m18.eqy)
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m19
     - common
     - datapath
     - ``rtl/common/slc_rr_arb.sv:49``
     - fill-one-to-zero
     - ``mask_q <= '1;``
     - ``mask_q <= '0;``
     - ``@(mshr_random|mshr_fill_errors)``
     - survived, proved equivalent by eqy (equivalent: an all-zero and an all-one mask both grant the lowest request, and the first advance rebuilds the mask from the grant, proved by dv/mutants/eqy/m19.eqy)
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m20
     - tagpipe
     - datapath
     - ``rtl/slice/slc_tagpipe_park.sv:102``
     - eq-to-ne
     - ``(t4_op_i.replay && (t4_op_i.entry == kept_entry)));``
     - ``(t4_op_i.replay && (t4_op_i.entry != kept_entry)));``
     - ``tagpipe_keep_replay``
     - killed by tagpipe_keep_replay (carried from rtl/slice/slc_tagpipe.sv:528, the compare of the offered MSHR with the one just allocated (mshr_free_index_i == mshr_alloc_q), which went away with the free vectors in the tag pipeline, to the owner match of the kept write-back entry; carried with the kept entry into slc_tagpipe_park, where the op in T4 is the port t4_op_i)
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="tagpipe"``
   * - m22
     - tagpipe
     - datapath
     - ``rtl/slice/slc_tagpipe_decide.sv:211``
     - one-to-zero
     - ``result.clear_set  = 1'b1;``
     - ``result.clear_set  = 1'b0;``
     - ``tagpipe_o1``
     - killed by tagpipe_o1, line moved to 276
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="tagpipe"``
   * - m23
     - part
     - datapath
     - ``rtl/part/slc_part_counters.sv:47``
     - and-to-or
     - ``installs_d[part] += SumW'(events_q[slice].install &&``
     - ``installs_d[part] += SumW'(events_q[slice].install ||``
     - ``csr_regs``
     - killed by csr_regs
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m25
     - mshr
     - datapath
     - ``rtl/slice/slc_mshr.sv:119``
     - one-to-zero
     - ``OUT_RD_MISS, OUT_RD_MISS_NOALLOC: commit_alloc = 1'b1;``
     - ``OUT_RD_MISS, OUT_RD_MISS_NOALLOC: commit_alloc = 1'b0;``
     - ``mshr_random``
     - killed by mshr_random, line moved to 109
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="mshr wb"``
   * - m27
     - tagpipe
     - datapath
     - ``rtl/slice/slc_tagpipe_decide.sv:99``
     - zero-to-one
     - ``result = park(result, WAIT_MSHR, WAIT_INDEX_W'(hazard_i.mshr_index), 1'b0);``
     - ``result = park(result, WAIT_MSHR, WAIT_INDEX_W'(hazard_i.mshr_index), 1'b1);``
     - ``tagpipe_targets_full``
     - killed by tagpipe_targets_full, line moved to 123
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="tagpipe"``
   * - m28
     - tagpipe
     - datapath
     - ``rtl/slice/slc_tagpipe_decide.sv:212``
     - one-to-zero
     - ``result.plru_write = 1'b1;``
     - ``result.plru_write = 1'b0;``
     - ``tagpipe_*``
     - killed by tagpipe_init, line moved to 277
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="tagpipe"``
   * - m29
     - port
     - datapath
     - ``rtl/port/slc_port.sv:165``
     - plus-to-minus
     - ``bytes   = (13'(len) + 13'd1) << size;``
     - ``bytes   = (13'(len) - 13'd1) << size;``
     - ``port_reset``
     - killed by port_reset, line moved to 186
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="port"``
   * - m30
     - tagpipe
     - datapath
     - ``rtl/slice/slc_tagpipe_decide.sv:107``
     - zero-to-one
     - ``result = park(result, WAIT_MSHR, WAIT_INDEX_W'(hazard_i.mshr_index), 1'b0);``
     - ``result = park(result, WAIT_MSHR, WAIT_INDEX_W'(hazard_i.mshr_index), 1'b1);``
     - ``tagpipe_ord_o3``
     - killed by tagpipe_ord_o3, line moved to 131
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="tagpipe"``
   * - m31
     - port
     - control
     - ``rtl/port/slc_port_rob.sv:347``
     - gt-to-ge
     - ``if (Halves > 1) begin``
     - ``if (Halves >= 1) begin``
     - ``port_*``
     - killed by port_random port_same_id port_backpressure port_reset port_reset_access, line moved to 352
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="port"``
   * - m33
     - csr
     - control
     - ``rtl/csr/slc_csr.sv:463``
     - fill-zero-to-one
     - ``err_info_word = '0;``
     - ``err_info_word = '1;``
     - ``csr_*``
     - killed by csr_regs csr_reset csr_errors, line moved to 485
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m34
     - maint
     - control
     - ``rtl/slice/slc_maint.sv:127``
     - zero-to-one
     - ``pass_active_q <= 1'b0;``
     - ``pass_active_q <= 1'b1;``
     - ``@(slice_smoke|slice_maint_walk|slice_maint_flush_way|slice_maint_flush_speed|slice_maint_flush_marked|slice_maint_flush_r1|slice_maint_flush_random)``
     - killed by slice_maint_walk slice_maint_flush_way slice_maint_flush_speed slice_maint_flush_marked slice_maint_flush_r1 slice_maint_flush_random, line moved to 150
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m35
     - port
     - control
     - ``rtl/port/slc_port_rd.sv:94``
     - and-to-or
     - ``assign ar_fire   = arvalid_i && arready_o;``
     - ``assign ar_fire   = arvalid_i || arready_o;``
     - ``port_*``
     - killed by port_random port_same_id port_backpressure port_reset port_latency port_bandwidth port_aw_rate port_reset_access
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="port"``
   * - m36
     - mshr
     - control
     - ``rtl/slice/slc_mshr_buf.sv:243``
     - zero-to-one
     - ``retry_valid_q <= 1'b0;``
     - ``retry_valid_q <= 1'b1;``
     - ``@(mshr_random|mshr_fill_errors)``
     - killed by mshr_random mshr_fill_errors
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m37
     - mshr
     - control
     - ``rtl/slice/slc_mshr.sv:129``
     - eq-to-ne
     - ``(commit_i.valid && commit_i.outcome == OUT_PARK);``
     - ``(commit_i.valid && commit_i.outcome != OUT_PARK);``
     - ``@(mshr_random|mshr_fill_errors)``
     - killed by mshr_random mshr_fill_errors, line moved to 127
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m38
     - wb
     - control
     - ``rtl/slice/slc_wb.sv:211``
     - or-to-and
     - ``assign send_ready      = retry_valid_q || send_valid;``
     - ``assign send_ready      = retry_valid_q && send_valid;``
     - ``mshr_wb_*``
     - killed by mshr_wb_random mshr_wb_forward_stress mshr_wb_forward_shared mshr_wb_ready_patterns, line moved to 236
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m39
     - maint
     - control
     - ``rtl/slice/slc_maint.sv:321``
     - bitor-to-bitand
     - ``assign wb_busy_now = wb_busy_i | wb_alloc;``
     - ``assign wb_busy_now = wb_busy_i & wb_alloc;``
     - ``@(slice_smoke|slice_maint_walk|slice_maint_flush_way|slice_maint_flush_speed|slice_maint_flush_marked|slice_maint_flush_r1|slice_maint_flush_random|slice_maint_walk_flush)``
     - killed by slice_maint_flush_way slice_maint_flush_marked slice_maint_flush_r1 slice_maint_flush_random slice_maint_walk_flush, line moved to 419
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m40
     - wb
     - datapath
     - ``rtl/slice/slc_wb.sv:479``
     - zero-to-one
     - ``around_q[entry]   <= 1'b0;``
     - ``around_q[entry]   <= 1'b1;``
     - ``mshr_wb_*``
     - survived, line moved to 547, proved equivalent by eqy (equivalent: around_q is read only in the full-line flag of forwarding, which also needs busy_q, and busy_q is set only by the allocation that loads around_q, so the reset value is never read. Every output compared from reset with free inputs, proved by dv/mutants/eqy/m40.eqy (bash dv/mutants/eqy/prove.sh m40))
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m41
     - mshr
     - datapath
     - ``rtl/slice/slc_mshr_buf.sv:224``
     - and-to-or
     - ``assign drop       = rsp_access && !out_free;``
     - ``assign drop       = rsp_access || !out_free;``
     - ``@(mshr_random|mshr_fill_errors)``
     - killed by mshr_random mshr_fill_errors
     - ``make mutants VARIANT=slc8 SEED=11``
   * - m42
     - port
     - datapath
     - ``rtl/port/slc_port_wr.sv:424``
     - zero-to-one
     - ``send_beat_q  <= 1'b0;``
     - ``send_beat_q  <= 1'b1;``
     - ``port_*``
     - survived, proved equivalent by eqy (equivalent: send_beat_q is loaded with the first beat in the cycle a line op starts sending and reaches the buffer read address and the output register only while a send is valid, so the reset value is never read. Every output compared from reset with free inputs, wr_o while wr_valid_o is asserted, proved by dv/mutants/eqy/m42.eqy (bash dv/mutants/eqy/prove.sh m42))
     - ``make mutants VARIANT=slc8 SEED=11 UNITS="port"``

.. mutant rows end
