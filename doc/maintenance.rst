Maintenance
===========

Each slice has one ``slc_maint``. It initializes the tag array after reset,
runs the decay walker and runs flushes. All three send their steps to the tag
pipeline through one maintenance channel (``maint_valid_o``, ``maint_o``) and
learn the result from the slice's commit broadcast (``commit_i``).

After reset ``slc_maint`` writes all 1,024 tag sets invalid with valid check
bits and clears the PLRU array, one set per cycle, all slices in parallel. The
request ports stay not-ready until every slice has finished.

Ports
-----

==================  ======  ==========================================================
Port                Dir     Meaning
==================  ======  ==========================================================
``maint_valid_o``   out     a step is offered, from the step register
``maint_ready_i``   in      the tag pipeline takes the step in this cycle, from its landing flop
``maint_o``         out     op, set, ``urgent``, ``scrub`` and ``scrub_way``, from the step register; ``urgent`` is driven in every cycle
``init_done_o``     out     initialization finished, from a flop
``commit_i``        in      registered commit record of the tag pipeline
``walk_cfg_i``      in      WALK_CFG.SCRUB_EN and SCRUB_SHIFT
``walk_late_o``     out     one-cycle pulse when a pass reaches 2^12 cycles unfinished
``flush_i``         in      flush command, ``start`` is a one-cycle pulse
``flush_sel_o``     out     selector of the running flush, held from start to done
``flush_mark_o``    out     one-cycle pulse in the first busy cycle, marks MSHRs
``flush_done_o``    out     toggle of the last command finished, from a flop
``mshr_marked_i``   in      MSHRs marked by this flush and not yet retired, registered in ``slc_mshr``
``wb_busy_i``       in      write-back entries allocated and without their B response
``flush_wait_o``    out     a flush step waits for a write-back release, from a flop
``flush_grant_i``   in      one-cycle pulse, a released write-back entry is kept for it
``maint_keeper_o``  out     the flush step on ``maint_o`` is the one the entry is kept for, from the step register
==================  ======  ==========================================================

The step on the channel sits in a step register. It is loaded in every cycle
with the step that the next state of the engine selects, so it always shows
the step that the registered state selects, one cycle after reset at the
earliest. ``maint_ready_i`` comes from the tag pipeline's landing, which takes
an offered step whenever it is empty, whether or not the step wins T0 in that
cycle. A landed step keeps the priority of its kind, so a landed walk step on
schedule still waits for a slot that no new request can use.

Initialization steps are offered first. After that the channel carries, in
this order of priority:

- an urgent walk step (see Walker below);
- a flush step, whenever the flush engine has one;
- a walk step that is not urgent.

An initialization step stays on the channel until it is taken. A walk step
that is not urgent and not taken may be replaced by a flush step in the next
cycle, and a flush step that is not taken may be replaced by an urgent walk
step or withdrawn in the cycle after a flush step starts to wait for a
write-back entry. The tag pipeline keeps nothing of a step it has not taken,
so a step can be withdrawn at any time before it is taken.

The urgent walk step goes first because a flush can offer steps for far
longer than a pass. A range flush over many sets visits each set once per
matching line, and a flush under memory backpressure sends a step again for
every write-back entry it is given. Without the rule the walker would miss
its deadline, and the epoch hold would then stop the epochs of every
partition in every slice until the flush ended. With it the walker takes
about the slots of its schedule (1,024 in 3,840 cycles), and the flush keeps
the rest.

Walker
------

The walker follows the decay notes (Decay and the walker, The walker), with
the urgency schedule given below. Its first pass starts in the cycle after
``init_done_o`` rises.

- A pass timer counts the cycles of the current pass. When it reaches 2^12
  and the pass has finished, the next pass starts in that cycle.
- A pass has finished when the walk steps of all 1,024 sets have committed.
  ``slc_maint`` counts the OP_WALK commits on ``commit_i`` for this.
- Steps of one pass issue in set order without waiting for each other's
  commits. Set 0 of the next pass is issued only after set 1023 has committed.
- If the pass has not finished when the timer reaches 2^12, ``walk_late_o``
  pulses in the next cycle, the timer stops, every further step of the pass
  is urgent, and the next pass starts in the cycle after the commit of set
  1023 has been counted.

A walk step is urgent when ``15 x issued < 4 x t``, where ``issued`` is the
number of walk steps of the pass taken by the tag pipeline and ``t`` is the
pass timer, and it is always urgent once the pass is late. This is the linear
schedule that reaches 1,024 sets at ``t`` = 3,840, 256 cycles before the end
of the pass. The flag is registered, so it follows the counts of the previous
cycle, and a step in flight counts as done. A step counts as taken when the
tag pipeline's landing takes it, which may be before it issues.

The flag goes out as ``maint_o.urgent`` in every cycle, with a step of any
kind or with none. A walk step that waits in the landing turns urgent from
it, because the last step of a pass has no walk step behind it to carry the
urgency. Without this, that step waited for an idle slot under a stream of
hits into the slice and the pass ran late (``top_walker_starved``).

We chose this schedule over one with a lead at the start of the pass, because
a lead makes the first steps of every pass urgent even when the walker is
alone, and a read arriving then would wait behind them and miss the 16-cycle
hit latency.

A walk step that is not urgent must only take a tag slot that no new request
wants. The tag pipeline issues it only in cycles in which no new request can
issue, whether the step arrives straight or waits in the landing, and only
while no other walk step is in T1 or T2 and the one in T4 does not write, so
steps on schedule are at least three cycles apart. A new request that arrives while the step is in T1
to T4 is not held behind it, and a step that writes its set lets such a
request read first (tag pipeline notes, Hazards and holds).

The pass number ``n`` counts passes from 0 after reset and wraps at 2^14. With
``k`` = SCRUB_SHIFT (values above 10 act as 10), walk step ``s`` of pass ``n``
carries ``scrub = 1`` when SCRUB_EN is set and ``s mod 2^k = n mod 2^k``, with
``scrub_way = (n >> k) mod 16``. ``slc_maint`` registers the configuration,
so a change of WALK_CFG applies to steps offered from the second cycle after
it. Whether the scrub is performed is decided by the tag pipeline at the
step's commit.

Flush
-----

Software starts a flush with a selector and an operation (Registers, Flush).
Each slice walks its sets in order through the tag pipeline (T0 to T4), one
flush step per set visit. A step processes at most one matching line, the
lowest matching way, and the set is visited again until no line in it
matches, so a set without a match costs one tag slot. Flush steps take the
maintenance slot ahead of walk steps that are not urgent and ahead of new
requests. Installs, replays, correctable-error rewrites and urgent walk steps
come first.

A line matches when it is valid, not fill-pending, and selected:

=========  ==============================================================
Selector   Line selected
=========  ==============================================================
PARTID     The owner partition of the line equals FLUSH_SEL.PART
RANGE      The line address is in ``[base, base + size)``, with base and size
           in bytes from FLUSH_BASE and FLUSH_SIZE, both line aligned; a size
           of 0 selects nothing, and the range ends at the top of the 40-bit
           address space
WAY        The way of the line is set in FLUSH_SEL.WAYS
=========  ==============================================================

The operations act on a matching line as follows:

=========  ================================  ==============================
Operation  Dirty line                        Clean line
=========  ================================  ==============================
CLEAN      Written back, stays valid, clean  Not matched
INV        Dropped, its data is discarded    Dropped
CLEAN_INV  Written back and dropped          Dropped
=========  ================================  ==============================

A write-back takes a write-back entry and a victim read in the data queue,
like the eviction of a dirty victim. A step that needs a write-back entry
when none is free does nothing and waits, off the maintenance channel, until
a released entry is kept for it (Waiting for a write-back entry, below).
Each step writes the set once and removes at most one line, so the occupancy
counters stay exact.

MSHRs that match the selector when the flush starts are marked. For an MSHR
the partition is the requester's, the line is the MSHR's line and the way is
the way it will fill. MSHRs that will not install (no-allocate) are not
marked. A marked MSHR installs as usual, and when its install commits the
flush engine visits its set again. Ops that commit after the flush starts are
not ordered against it, so a line filled by a later miss may or may not be
flushed.

A flush is done only when all of the following hold:

- the walk is complete and every marked line has been processed;
- every write-back the flush caused has been acknowledged;
- every write-back entry, write-arounds included, that was pending when the
  flush started, or that was allocated before the walk and the marked MSHRs
  finished, has received its B response.

The last rule covers a dirty line that an ordinary miss evicts while the
walker is still on its way to that set. The walker then finds no copy of the
line, but its data is still on the way to memory, so reporting done before
that write-back is acknowledged would let software read stale memory, or let
an INV flush's late write overwrite newer memory contents.

Flush engine
~~~~~~~~~~~~

When ``flush_i.start`` arrives, ``slc_maint`` latches the command into
``flush_sel_o``, becomes busy and raises ``flush_mark_o`` in the next cycle. ``slc_mshr`` takes its open MSHRs as candidates in that cycle and
compares them with the selector one per cycle, so every mark shows within 50
cycles, long before the sweep ends. The sweep starts in the cycle after the
mark. ``slc_maint`` relies on two rules of ``mshr_marked_i``, which
``slc_mshr`` drives from a register:

- the mark of an MSHR whose install commits in cycle c shows in cycle c + 1;
- a mark shows within 50 cycles of ``flush_mark_o`` and stays until its MSHR
  retires, which is at least two cycles after the install commits.

The sweep covers 1,024 sets at one per cycle at most, so no mark can appear
after the sweep has closed.

Steps come from two sources, and a revisit goes ahead of the sweep pointer:

- the sweep pointer, which runs over sets 0 to 1023 once;
- the revisit list, a 32-entry FIFO of sets. A flush commit with
  ``again = 1`` pushes its set, and so does the commit of an install op
  (OP_INSTALL) of a marked MSHR. The push is made from a register in the
  cycle after the commit, because the mark of the installing MSHR is read
  then. Both kinds come from the one commit record, so there is at most one
  push per cycle.

The revisit list is kept in a 32 x 10 ``slc_ram_1r1w`` on a macro, and its
head word is read again in every cycle that the list holds a set. A set pushed
into a list that is empty after this cycle's pop is also kept in a register,
because the RAM returns the old word at that address in the next cycle. A
pushed set can therefore be taken in the next cycle, as from a flop FIFO.

The next steps wait in two offer registers, which are offered in the order
they were loaded. An offer register that is free at the start of a cycle is
loaded in that cycle, with the head of the revisit list or else the sweep
pointer. This choice is made from registered state only, and
``maint_ready_i`` just frees the register on the channel and moves the head
to the other one. One register is therefore loaded while the other one is
taken, and flush steps can issue in consecutive cycles. ``maint_ready_i``
reaches ``slc_maint`` from another block of the layout, so it only selects
between values built without it, and the step register is the only place
where it meets the choice of the next step. The slack of that path has not
been measured since the step register was added.

A revisit does not pass a step that is already in an offer register, so it
waits behind at most two steps. While an urgent walk step holds the channel
the offer registers keep their steps, and once both are full the revisit list
and the sweep pointer stand still. A step never waits for the commit of an
earlier step, except that a revisit exists only once the commit that asked for
it has been seen. Two steps on one set are kept apart by the tag pipeline's
same-set hold.

The sweep pointer only loads a step while the flush holds fewer than 10 sets
in the revisit list, the two offer registers, flight (taken and not yet
committed, the tag pipeline's landing included), the wait register and the
push register. We call these the flush's tokens. A token moves between those
places and leaves only when its step commits without ``again``, and a marked
MSHR adds one when its install pushes. The list holds at most 32 sets, which
is 10 tokens less the two offer registers plus 24 marked MSHRs, for this
reason:

- The count of tokens plus marked MSHRs that have not yet pushed grows only
  when the sweep loads a step, which needs fewer than 10 tokens, so it never
  exceeds 10 + 24.
- The list grows only in a cycle without a pop, and with a set in the list
  that means both offer registers were full at the start of the cycle. At
  the end of that cycle both are still full, or one of their steps is in
  flight, so two tokens are outside the list.

The bound does not depend on the depth of the tag pipeline. An assertion
checks that a push always finds room, and ``slice_maint_flush_bound`` drives
the list to 32 sets. With an idle tag pipeline and a walker
that has finished its pass, a flush that finds nothing takes about 1,040
cycles from start to done. Started together with a pass, it shares the slots
with the walker's schedule and takes about 1,400 cycles.

Write-back tracking implements the last rule above. In the mark cycle the
tracked set is loaded with every busy write-back entry. While the sweep is
open it is reloaded each cycle with every busy entry, including one that this
cycle's commit allocates. Once the sweep is closed, entries only leave the set
when their B response arrives. The sweep is open while any of the following
holds: the pointer has not reached 1024, a step is in an offer register or in
flight, a revisit is pushed or the revisit list is not empty,
``mshr_marked_i`` is not zero, or a step waits for a write-back entry or has
not yet been sent again.

The flush is done in the first cycle in which the sweep is closed and no
tracked entry is busy. In the next cycle the engine is idle and
``flush_done_o`` takes the command's ``toggle``, so the register block can
tell this done from the done of an earlier command (Registers, Flush). A new
command can be taken from then on.

Waiting for a write-back entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A step that finds no free write-back entry commits ``OUT_SKIP`` with
``again``. If no step waits yet, this one starts a wait: its set is kept in a
register, ``flush_wait_o`` rises in the next cycle, and no flush step is
offered while it waits. A flush step on the channel in the commit cycle can
still be taken. A step that finds no entry while another waits, or before
the waiting one has been sent again, is pushed onto the revisit list as
before. The flush thus
holds no tag slot while the entries stay busy, and new requests, replays and
walk steps pass it. Hits and ops that need no write-back entry never wait on
it.

``slc_wb`` keeps released entries for the waiting step and for the oldest
parked miss that needs one, in turns when both wait (MSHRs and write-back
entries, Kept entry). When it keeps one for the flush, ``flush_grant_i``
pulses, the wait ends, and in the next cycle the waiting set is offered
ahead of the offer registers, with ``maint_keeper_o`` high. The tag pipeline
marks that step as the owner of the kept entry, and only the owner can take
it at T4, so the ops already in T1-T3 cannot. An urgent walk step still goes
ahead of it. Once it is taken the flush goes on from the offer registers, and
its next step that finds no entry waits again.

Under slow B responses the flush therefore cleans one line per kept entry,
and while parked misses wait as well it gets every other one. In
``top_flush_walker`` (``make test VARIANT=slc8 TESTS='top_flush*'``, seed 11)
the CLEAN_INV of 480 dirty lines took 47,312 cycles, and the longest read of
the flushed slice during the flush took 65 cycles, on the RTL with the two
offer registers and before the MSHR fill register, the write-back send path
and the data merge stage. With those, the CI run gave a longest read of 397
cycles. We had first tried a
revisit that waited for a release without keeping it. Its entries were taken
by misses that reached T4 first, and a CLEAN_INV under misses in a quarter of
the cycles did not finish.

Refusal
~~~~~~~

A flush command while a flush runs in any slice is refused. It changes
nothing and sets FLUSH_STATUS.REFUSED, and the running flush completes
unchanged. A command with operation 0 or selector 3 is refused in the same
way.

Verification
------------

``tb_maint`` runs ``slc_maint`` and ``slc_wb`` against a behavioural tag
pipeline with its own tag array, MSHRs and parked misses. The bench decides
every flush step from the selector and operation tables above and the walker
steps from the schedule in the decay notes, so the expected results do not
come from the RTL. It issues installs, replays of parked misses, maintenance
and new ops in that order, with the same-set hold of the tag pipeline and
its park credit, and it plays the data queue and the memory for ``slc_wb``.
Its tag pipeline has a one-entry landing at the maintenance input, with
``maint_ready_i`` from a flop, in which a walk step on schedule turns urgent
in the cycle after ``maint_o.urgent`` is seen, and its MSHR marks reach
``slc_maint`` through one more register, as from ``slc_mshr``. The bench
checks ``maint_o.urgent`` against its schedule in every cycle of a pass. Its own reference of the write-back
wait and of the keep rule is checked in every cycle: ``flush_wait_o``, no flush step on offer while one waits, the
waiting set sent again first and marked as the owner after its keep, and
which release is kept for whom. At T4 only the owner may take a kept
entry. The bench also keeps its own copy of the two offer registers, the
revisit list, the push register, the sweep pointer and the steps in flight,
loaded by the rules above, and in every cycle of every test it checks that a flush step is on
offer exactly when the copy has one (or an urgent walk step stands in for
it), and on the set the copy gives.

================================  ==============================================================
Test                              What it checks
================================  ==============================================================
``slice_maint_walk``              pass starts, set order, one late pass with its pulse (no step taken in the first 3,500 cycles of a pass), urgency, scrub sets and ways for SCRUB_SHIFT 0, 2 and 15, traffic from 0 to 100 percent
``slice_maint_flush_way``         CLEAN_INV, CLEAN and INV by way mask with 80 percent dirty lines and slow B responses, so steps run out of write-back entries and revisit
``slice_maint_flush_speed``       a flush that finds nothing finishes within 1,456 cycles when started with a walker pass, and within 1,084 cycles after the walker has finished its pass
``slice_maint_flush_marked``      CLEAN_INV by partition with MSHRs open at the start, in each of three rounds one of them in sets 1 to 3 held back for 2,000 cycles, so at least three install after the sweep passed their set
``slice_maint_flush_r1``          a selected dirty line evicted by a replayed miss, and write-arounds to selected addresses, while the sweep is on its way, with B responses after 2,500 to 3,500 cycles
``slice_maint_flush_random``      eight random selectors and operations under 25 percent miss traffic
``slice_maint_flush_pressure``    CLEAN_INV of 768 dirty lines under misses with dirty victims in a quarter of the cycles and B responses after 200 to 600 cycles; the flush finishes, every parked miss replays, and keeps went to the flush, to parked misses and in turns
``slice_maint_flush_ready``       ready held low and high over flush offers in every pattern of six cycles, through a CLEAN_INV of 80 percent dirty lines with revisits and write-back waits and a flush by partition with marked MSHRs; all 64 patterns must occur
``slice_maint_walk_flush``        CLEAN_INV of 96 sets of dirty lines with B responses after 200 to 400 cycles, under read hits in every cycle, so the flush runs for several passes; no pass is late, and a flush step withdrawn for an urgent walk step comes back on the same set
``slice_maint_walk_starved``      the walker runs ahead on an idle pipeline, then read hits want every slot from the cycle the last step of the pass is offered, so that step lands on schedule with nothing behind it; five passes of hits follow, and no pass may be late
``slice_maint_init_stall``        no initialization step taken for 300 cycles after reset and then 30 percent refused; every set initialized once, a refused step offered again unchanged, ``init_done_o`` eight cycles after the last step
``slice_maint_flush_bound``       INV by partition of 64 sets full of matching lines with all 24 MSHRs marked and held back, and a model pipeline of eight stages after T0; once the flush holds 10 tokens the maintenance input stalls and the marked MSHRs install, and the revisit list must reach 32 sets, no more (cover point ``revisit_full_c``)
================================  ==============================================================

The bench does not depend on the variant. With the step register, the
landing, the token limit and the urgency in every cycle, its twelve tests
were run at seed 11 in both variants (``make test VARIANT=slc2
TESTS='slice_maint_*'``, the same for slc8), and all passed; other seeds were
not run. The earlier ``slc_maint``, which drove ``urgent`` only with a walk
step on offer, failed ``slice_maint_walk_starved``: the last step of the
first pass never left the landing, and no later pass started. In
``slice_maint_flush_pressure`` the flush took 36,544 cycles, and no miss
stayed parked longer than 864 cycles. In ``slice_maint_flush_speed`` the two
flushes took 1,401 and 1,033 cycles. A copy of ``slc_maint`` with a limit of
11 tokens, and a bench that allowed it, failed ``slice_maint_flush_bound`` on
``revisit_room_a``.

At done every test checks that no line present or pending at the start still
matches, that no marked MSHR is uninstalled, and that every write-back entry
busy at the start, caused by the flush, or holding a selected line and
allocated before the last flush step committed, has its B response.

Three faults planted in copies of ``slc_maint`` were each caught: tracking
only the write-backs busy at the start, dropping the revisit of a marked
MSHR's set (caught by ``slice_maint_flush_marked`` only), and dropping the
revisit for ``again``. A fourth copy that tracked only the flush's own
write-backs was caught by ``slice_maint_flush_r1`` alone. The step reference
caught two more at seed 1: a copy with a single offer register refilled in
the cycle its step was taken (in ``slice_maint_flush_way``,
``slice_maint_flush_ready`` and ``slice_maint_walk_flush``), and a copy that
loaded an offer register only when both were empty, which halves the step
rate (in ``slice_maint_flush_speed`` and ``slice_maint_flush_ready``).

The bench stands in for the tag pipeline, so the tag pipeline's own flush and
walk decisions are covered only by the top-level tests.
