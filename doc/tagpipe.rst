Tag pipeline
============

The tag pipeline (``slc_tagpipe``) is where every line operation of a slice
is decided. It reads the tags and PLRU bits of one set, checks the line
against the MSHRs, the write-back entries and the replay queue, and commits
exactly one decision per op at stage T4. ``slc_tagpipe`` itself holds the
stage records, the port schedule, the epoch view of the slice and the T4
controls around the decision. Its submodules are:

==========================  ==========================================================
Module                      Work
==========================  ==========================================================
``slc_tagpipe_store``       tag and PLRU arrays and their port flops, the T3 and T4 copies
                            of the set, the 16 syndromes and the shared tag corrector
``slc_tagpipe_lookup``      T3 lookup (tag compare, stamp test, flush match, victim choice
                            through ``slc_repl``) and the lookup record held for T4
``slc_tagpipe_decide``      commit decision, combinational
``slc_tagpipe_commit``      registered commit record, write ack and events
``slc_tagpipe_setwr``       set write register and PLRU write register
``slc_tagpipe_fields``      request field table and read slots
``slc_tagpipe_issue``       the four landings (``slc_tagpipe_land``), walk urgency, install dirty
                            merge, park credit and the T0 pick
``slc_tagpipe_hazard``      CAM answers for the op in T2 and the hazard records of T3 and T4,
                            kept current against releases
``slc_tagpipe_park``        replay queue (``slc_replay``), free MSHR and write-back vectors and
                            the kept write-back entry (``slc_tagpipe_alloc``)
``slc_excl``                exclusive monitor
==========================  ==========================================================

The maintenance unit (``slc_maint``) feeds it initialization, walk and flush
steps.

The rules of order and replay that this pipeline implements are those of the
Slice ordering, merging and replay notes. This document describes the
pipeline as built and gives what a reference model needs to reproduce every
decision.

Arrays
------

==============  ================  ================================================
Array           Organization      Wrapper
==============  ================  ================================================
Tag             1024 x 576 bits   four ``slc_ram_sp`` of 256 sets, one read or one set write a cycle
PLRU            1024 x 15 bits    ``slc_ram_1r1w``, read with the tags, written after commit
Field table     32 x 24 bits      ``slc_ram_1r1w`` on a macro, see Request fields
Replay payload  16 x 13 bits      ``slc_ram_1r1w`` on a macro, see Replay queue
==============  ================  ================================================

The tag array is built from four wrappers of 256 sets (set[9:8] picks the
wrapper) so that the choice of the wrapper read is merged into the T3 load.
One wrapper of 1024 sets would put its own 4:1 multiplexer of all 576 bits in
front of that load. Each wrapper maps onto 9 of the same 36 macros.

Way *w* of a tag word occupies bits ``[36w+35:36w]`` and holds a
``tag_word_t``: seven SECDED check bits above the 29-bit ``tag_entry_t``
(valid, dirty, partition, key). The key is ``{tag, stamp}`` in slc8 and the
23-bit tag in slc2. The compare ignores the stamp. Stamps are written and
read as the Decay and the walker notes describe.

Pipeline
--------

========  ====================================================================
Stage     Work
========  ====================================================================
T0        Pick one op: install, replay, correctable-data rewrite, maintenance, new request,
          each from its input or its landing; a new request stores its fields in the field table
T1        Tag and PLRU read
T2        RAM outputs taken into T3; registered MSHR and write-back CAM answers, replay-queue CAM
T3        SECDED syndromes of the 16 ways; one correction cycle per bad way. Tag compare,
          epoch view, dead and restamp test, flush match, victim choice, partition tables,
          youngest parked op (``slc_tagpipe_lookup``)
T4        Focus way, stale test, decision, exclusive check, replay queue and exclusive
          monitor update, field table read, PLRU write and set write scheduled, launch
          of a read hit (``launch_o``)
========  ====================================================================

Each stage holds one op and moves when the next stage is free. T4 commits
when ``data_ready_i`` is high, and a held T4 holds everything behind it
without losing state. The commit record (``commit_o``), the write ack and
the events are registered, so they appear one cycle after the commit cycle.
The request fields of the record come from the field table, read in the
commit cycle, and arrive together with it. ``data_ready_i`` therefore promises room for a commit that
``slc_data`` will see in the next cycle.

The address and enable of the tag and PLRU arrays come straight from flops
in ``slc_tagpipe_store``, because the tag address drives the pins of all 36
tag macros; each tag wrapper has its own enable flop. The port use of a cycle
is therefore chosen in the cycle before, in this order:

- the set write of a commit, always in the cycle after that commit;
- a read for the op held in T2, in every cycle after one in which it stayed;
- a read for the op in T1.

The op in T1 reads in every cycle that the port is free for it, whether or
not it can move, and it moves to T2 only in a cycle in which it reads. An op
in T1 therefore waits while a set write uses the port. T0 may still issue in
that cycle. Initialization steps do not read the tags, so one set is
initialized every cycle.

The tag and PLRU outputs are used only in the cycle right after their read,
because a macro may drive unknown data while it is idle or being written.
T2 works straight from the RAM outputs, and it moves only in a cycle in
which they carry its set. We keep no copy of the words. An op held in T2
reads its set again, so it can move from the cycle after its hold ends, and
the op behind it in T1 can move one cycle after that. A hold at T2 thus
costs one issue cycle. Holds come from T4 (``data_ready_i`` low or an
exclusive op waiting for its fields), when the slice is limited by its data path and not by issue. A
read hit that is not held takes no extra cycle.

The per-way work is placed as follows. T3 holds the tag compare, and next
to it two stamp tests and the flush match. A line is dead when its owner has
decay on and armed and its stamp is one step past the owner's view. A walk
step restamps a line when its owner's epoch moved in this pass and the stamp
is one step past the previous epoch. Each way selects its owner's flag and
epoch for both tests with a one-hot AND-OR. The dead bits feed the victim
select and the restamp bits (valid ways only) go to T4. A walk step never
needs the dead test, but we keep the two tests apart anyway, because a shared
test put the set 0 epoch compare of a walk step in front of the victim
select, and that path missed its budget at the slow corner
(``make pnr-check VARIANT=slc8 PNR_BLOCKS=tagpipe``). The stale test of a hit
concerns one way only and is made at T4 (below).

The range test of a flush is the package rule (``in_range``: base <= line <
base + lines, in ``slc_pkg``'s section "FLUSH RANGE RULE"), split at the tag.
The rule compares from bit 0 up with a carry (``not_below``), so a compare may
be split at any bit and its low part answered once. Within one set, every
way with the tag of ``base`` rebuilds to the same line, so the set and slice
bits are compared with ``base`` once and the result enters each way's tag
compare as its carry in; where the tags differ, the tags decide alone. The
end bound is handled the same way, one bit wider. Both bounds (``base`` and
``base + lines``) are registered from the selector, which is held while the
flush runs. A flush step reaches T3 at least three cycles after the start, so
the registers are current by then.

The lookup copies no entry of the set into its record. T4 reads the entry of
one way only, its focus way: a walk step its scrub way, a flush step its
lowest matching way, a request its hit way or, on a miss, its victim, and
every other op its hit way. The decision (hit entry, victim entry, flushed
entry, scrub check) and the commit record (line of a flush or scrub step,
victim line) take every entry they need from that one read. The focus way
depends on T4 registers only, so the read never waits for the decision.

The stale test of a hit reads the owner and stamp of the focus way and the
owner's view of the op's set from the epoch view. That view is the one the
lookup saw at T3: between T3 and T4 it changes only for the set of a walk
step, and the lookup of a request behind that step already takes the walked
view (a pass start moves every other set from E_cur to E_prev, which then
holds the same epochs). The decay
enables come from the tables read at T3, kept in the lookup record. A
request that carries a walk step's restamp mask (Hazards and holds) also
counts a hit on a masked way as stale.

The lookup holds its record for the op in T4, loaded when the op moves from
T3 to T4. The partition tables are therefore read once per op, at T3, and
the commit decides with what was read then.

Set storage
~~~~~~~~~~~

We keep the set as SECDED codewords from T2 on, so T3, T4 and the set write
register hold 16 x 36 bits and no stage re-encodes the set. These three
copies are what the one-port array needs: T3 and T4 hold different ops, and
the set write of a commit goes out in the next cycle while T4 already holds
the op behind it (design review A1).

T3 takes the words as read. The 16 syndromes are formed from the T3
register, so they always belong to the op in T3, and a way's syndrome is zero
once that way has been corrected. While any syndrome is not zero the op
stays in T3, and one shared corrector repairs the lowest bad way in each
cycle: a single-bit error is flipped back, any other error leaves the way
invalid with check bits that match (the check bits moved by the valid bit's
H column). A set with k bad ways thus spends k extra cycles in T3, and the
lookup results of those cycles are not used. Because the syndromes are those
of the T3 register, the op behind, waiting in T2, can never lend its
syndromes to a way of the op in T3 (design review A5). The correction works
from flops, which keeps it off the path from the tag macros.

The error report of the op names the lowest uncorrectable way, else the
lowest corrected way. Ways are repaired from the lowest up, so the first way
of each kind is the one reported, and a later uncorrectable way replaces a
reported correctable one.

The set write is performed from a register that loads the T4 words in
every cycle, together with the edits the commit decided. The ways that take
the new word are decoded before the register, one flop each, so the wide
multiplexer of the write data has a flop as its select:

- a restamp moves the stamp by one and XORs the check bits with the H
  columns of the stamp bits that changed;
- the one way with new contents goes through the only tag encoder;
- an initialization step writes zero, which is a codeword, into every way.

The PLRU read address has its own flop next to the tag address, so that the
row enables of the PLRU macros do not load the tag address net. The PLRU
write is registered as well and lands in the cycle after its commit,
together with the set write. An op on the same set reads no earlier than
the cycle after that, so it always sees the new bits.

Hazards and holds
-----------------

We do not forward T4 results. T0 holds an op whose set equals the set of
any op in T1, T2, T3 or T4, and it passes over a held op to the next
source. A set write is always performed in the cycle right after its
commit, before any younger op can read, so the compare against T4 also
covers a scheduled write. Every T4 decision on a set (set write, PLRU write,
MSHR or write-back allocation, park, MSHR close) is therefore seen by the
T1 read and the T2 CAM lookups of the next op on that set. Back-to-back ops on one set issue five
cycles apart, and ops on different sets issue every cycle, so read hits
spread over many sets run at one per cycle.

A new request is the one op that T0 does not hold behind a walk step of its
set, so that a walk step taken in an idle slot never delays a read hit. A
walk step allocates nothing and writes no PLRU bits, so only its walker
pointer move and its set write can concern the request:

- While the walk step is in T4, the lookup of an op of its set in T3 takes
  the walked view, because that op can move to T4 only with the step's
  commit.
- A walk step writes its set only for a restamp or a tag error, both known
  from its T4 registers. A request of that set that read the set before the
  write keeps the words it read and takes two masks from the step, the ways
  it restamps and the ways it corrected. The request takes them from the
  step's T4 registers while it is in T3, from the commit if it leaves T2 in
  that cycle, and from the registers of the set write if it leaves T2 in the
  cycle of the write. It keeps them in its T3 record until it moves to T4,
  and the restamp mask in its T4 record until it commits. A request that
  stays in T2 over the write reads the set again and takes nothing.
- The lookup counts a restamped way as dead when its owner has decay on and
  armed, which is what the new stamp gives under the walked view. At T4 a
  hit on a restamped way is stale when its owner has decay on, and a set
  write of the request restamps every masked way that it does not replace.
- The request corrects its bad ways in T3 like any op, but reports only the
  ways that the step did not correct. A way that went bad between the two
  reads is therefore reported once, by the request, and a tag error that the
  step found is logged once, by the step.

A request thus loses no cycle behind a walk step of its set, except for its
own correction cycles when the set has a tag error.

Walk steps also use the one tag port, for their T1 read and their set write.
Two rules keep the steps taken in idle slots out of the way of a request that
arrives after them:

- A walk step that is not urgent issues only while no other walk step is in
  T1 or T2 and the walk step in T4, if any, does not write its set. Its T1
  read then never meets a walk step's set write, so it leaves T1 in the next
  cycle, and a request that arrives behind it finds T1 free. Walk steps on
  schedule are therefore at least three cycles apart, and a pass of them
  alone takes at least 3,072 cycles, inside the schedule's 3,840. Other ops
  in the pipe do not stop a step, so that moderate traffic does not push the
  walker onto its urgency schedule.
- A walk step that writes its set commits one cycle late, in its first T4
  cycle only, when a new request waits at T0, T1 can take it while T3 and T4
  hold, and no op stays in T2 to read its set again. The request's T1 read
  then comes before the set write. The test reads the request's landing,
  initialization and park credit but not its set hold, so that the commit
  does not wait for the set compares. A step that waits for a request that
  is then held loses that one cycle only.

One case still costs an unloaded read hit cycles behind a walk step. A walk
step whose set has k bad tag ways spends k cycles in T3, and the ops behind
it wait, an op held in T2 also for its read again. The 16 cycles of the
read-hit latency are measured with no tag error. Read hits 0 to 8 cycles
behind a walk step of their set, reads of other sets while the walker
restamps a run of sets, and both kinds of read while the walker scrubs take
16 cycles (``make test VARIANT=slc8 SEED=11
TESTS='@(top_walk_hit_latency|top_walk_write_hit_latency|top_walk_scrub_hit_latency)'``).
With tag errors planted in the walked sets they take up to 19 cycles
(``top_walk_rewrite_hit_latency``, both variants).

The MSHR and write-back units compare the line of the op in T1
(``lookup_*_o``) and register the answer, which arrives in the op's first T2
cycle. We keep that answer while the op is held in T2. An answer shows
neither the commit on ``commit_o`` in its lookup cycle nor the entries
released in that cycle. The first cannot concern the op, because an op of
the committing set is held at T0 unless the committing op is a walk step,
which allocates nothing, and releases are tracked from the op's
first T2 cycle to T4:

- an MSHR match is dropped when that MSHR retires (``mshr_freed_i``), and
  the op is then decided as if the CAM had missed;
- a write-back match whose entry is released (``wb_freed_i``) parks the op
  already woken.

The write-back CAM must never report ``full_line`` for a write-around entry.
The replay-queue CAM answers for the op in T2 in every cycle. Free MSHRs and
write-back entries come from the tag pipeline's own free vectors (Free
entries and the kept write-back entry, below).

Issue order at T0
-----------------

Each of the four issue sources (``req``, ``install``, ``rcw``, ``maint``) has
a one-entry landing at T0, and its ready is the landing's empty flag, a
flop that is also low in the first cycle after reset. An op that finds its
landing empty goes straight into the arbiter and, if it wins, into T1 in the
same cycle, so a read hit gains no cycle. Only an op that does not issue
lands. A landed op competes under the same rules until it issues, and its
source offers nothing more in the meantime. Note that a ready therefore
means that the op is taken, not that it issued:

- A landed request holds neither a park credit nor a read slot. It takes
  both when it issues, and the credit is checked then, as for a request
  that arrives straight.
- A walk step on schedule that waits in the landing turns urgent in the
  cycle after ``maint_i.urgent`` is high. The walker drives that bit in every
  cycle, with or without a step on offer, because the last step of a pass
  has no step behind it.
- A landed install is marked dirty by every write merge into its MSHR that
  commits while it waits, and so is an install taken in the cycle after such
  a merge, which the MSHRs show only a cycle later.

Installs come first, then the oldest woken replay, then correctable-data
rewrites, then maintenance steps, then new requests. A walk step with
``urgent`` clear is the exception: it is issued only in a cycle in which no
new request can issue (none valid, held by its set, no park credit, or
initialization not done), and only while no other walk step is in T1 or
T2 and the one in T4 does not write (Hazards and holds). Initialization
and flush steps, and urgent walk steps, go ahead of new requests. New
requests are accepted only after ``init_done_i`` and only while the park credit allows:
the allocated replay entries plus the new requests in T1-T4 must be fewer
than 16. A full replay queue therefore stops only new requests, while
installs, replays and maintenance continue. If the oldest woken replay is
held by its set, no younger replay passes it. A flush step issued with
``maint_keeper_i`` high is marked as the owner of the kept write-back entry,
and the mark rides with it to T4.

Commit decisions
----------------

Reads and writes are decided by the first row that applies.

==  =========================================  =======================================================
#   Case                                       Outcome
==  =========================================  =======================================================
1   Older parked op on the line                ``OUT_PARK``, waits for the youngest such op to commit
2   Read, line in an open MSHR                 ``OUT_RD_MERGE``, or ``OUT_PARK`` on that MSHR with 4 targets
3   Write, line in an open MSHR                ``OUT_WR_MERGE`` if the MSHR has no read targets and is not no-allocate, else ``OUT_PARK`` on it
4   Read, line in a write-back entry           ``OUT_RD_FORWARD`` if the whole line is buffered, else ``OUT_PARK`` on the entry
5   Write, line in a write-back entry          ``OUT_PARK`` on the entry
6   Read hit                                   ``OUT_RD_HIT``
7   Write hit                                  ``OUT_WR_HIT``, dirty set in a set write if the line was clean
8   Read miss, allocating                      ``OUT_RD_MISS``
9   Read miss, not allocating                  ``OUT_RD_MISS_NOALLOC``
10  Full-line write miss, allocating           ``OUT_WR_MISS_FULL``
11  Partial write miss, allocating             ``OUT_WR_MISS_PARTIAL``
12  Write miss, not allocating                 ``OUT_WR_AROUND``
==  =========================================  =======================================================

An op allocates when its hint is not no-allocate and its partition's mask
is not empty. The stash hint on a read, the reserved hint and the stash hint
on a partial write all behave as normal. ``OUT_WR_MERGE`` sets the dirty bit
of the fill-pending way in its own set write.

An allocating miss takes all its resources in one commit or parks:

=======================================================  ==================  ============================
Condition, checked in this order                         Wait                Woken by
=======================================================  ==================  ============================
No way in the mask that is not fill-pending              ``WAIT_SET``        any MSHR freed
No free MSHR (rows 8, 9, 11)                             ``WAIT_ANY_MSHR``   any MSHR or spare write-back release
Dirty victim and no free write-back entry                ``WAIT_ANY_MSHR``   as above, or an entry kept for it
No free write-back entry (row 12)                        ``WAIT_ANY_MSHR``   as above, or an entry kept for it
=======================================================  ==================  ============================

The ordering rules name a narrower event for the last three rows (the lowest
open MSHR on a way of the mask, or the lowest busy write-back entry). We wake
on any release instead, because the CAMs do not name those entries. Every
event the rules name is among ours, and a wake-up that comes too early costs
one replay and never an error. An op that parks on ``WAIT_ANY_MSHR`` is woken at once if an MSHR
or a spare write-back entry was freed in the cycle before. A spare release is
one that no owner keeps. The last two rows also mark the entry as waiting for a
write-back entry, which makes it a candidate for a kept one.

Exclusive writes are checked where they would write. An exclusive write
that reaches rows 3, 7 or 10-12 without a live reservation for its port, ID
and line commits ``OUT_EXCL_FAIL`` before any resource check, writes
nothing, allocates nothing and is acknowledged OKAY. Its write data buffer
line is released by the data path through the commit. Parks in rows 1-5 come
first.

Installs, initialization steps and rewrites never park.

==========================  ===========================================================
Op                          Outcome
==========================  ===========================================================
Install, fill error, clean  ``OUT_INSTALL_DROP``, way invalidated if it still holds the line
Install, otherwise          ``OUT_INSTALL``, tags rewritten only if the way no longer holds the line or must turn dirty
Initialization step         ``OUT_INIT``, set written invalid, PLRU cleared
Rewrite (``rcw_i``)         ``OUT_RCW`` if the way still holds the line, else ``OUT_SKIP``
Walk step                   ``OUT_WALK``, set written only for a restamp or a tag error
Flush step                  ``OUT_FLUSH_CLEAN``, ``OUT_FLUSH_INV`` or ``OUT_SKIP``, see below
==========================  ===========================================================

A walk step restamps and scrubs as the Decay and the walker notes describe.
Its scrub is queued (``commit_o.scrub``) when ``maint_i.scrub`` is set and
way ``scrub_way`` is valid and not fill-pending, as seen by the MSHR CAM at
T1. The commit then carries that way and its line address. Otherwise ``way``
and ``line`` are zero.

A flush step reads the selector on ``flush_sel_i``, which ``slc_maint``
holds for the whole flush. A way matches when it is valid, not fill-pending,
selected, and dirty if the operation is CLEAN. The lowest matching way is
processed:

==================  ================================  ===================  ========================
Operation           Lowest match                      Outcome              Action
==================  ================================  ===================  ========================
CLEAN               dirty (clean lines do not match)  ``OUT_FLUSH_CLEAN``  written back, kept clean
INV                 dirty or clean                    ``OUT_FLUSH_INV``    dropped, no write-back
CLEAN_INV           dirty                             ``OUT_FLUSH_INV``    written back and dropped
CLEAN_INV           clean                             ``OUT_FLUSH_INV``    dropped
CLEAN or CLEAN_INV  dirty, no free write-back entry   ``OUT_SKIP``         nothing, ``again`` set
any                 none                              ``OUT_SKIP``         nothing
==================  ================================  ===================  ========================

``slc_maint`` makes a step that skipped for want of an entry wait for a kept
one, and it sends the step again as the owner (Maintenance, Waiting for a
write-back entry).

A write-back takes a write-back entry and sets ``victim``, so ``slc_wb`` and
``slc_data`` treat it as the eviction of a dirty victim. ``again`` is also
set when more than one way matched. The commit carries the processed way,
its line in both ``line`` and ``victim_line``, and its owner in ``part``.
The write-back entry comes from the free vector at T4 as for a request. Flush and walk steps never change the PLRU
bits.

Free entries and the kept write-back entry
------------------------------------------

``slc_tagpipe_alloc`` holds one free bit per MSHR (24) and per write-back
entry (16), all set at reset. A commit that allocates clears its bit, and a
pulse on ``mshr_freed_i`` or ``wb_freed_i`` sets it, both from the next
cycle. T4 takes the lowest free entry of the registered vector, so two
commits in consecutive cycles never share an entry, and an entry released in
cycle *c* can be allocated by a commit in cycle *c* + 1. ``commit_o.mshr`` and
``commit_o.wb`` name the entry, and the owning unit allocates exactly that
one.

A release can race a commit that extends the life of its entry. The units
see a commit on ``commit_o``, a cycle after T4 decided it, and a release
pulse in that cycle was sent before the unit saw the commit. A read merge
into a no-allocate MSHR (``OUT_RD_MERGE``) or a forward from a write-back
entry (``OUT_RD_FORWARD``) keeps such an entry valid, and the unit releases
it again later. We register the MSHR and write-back index of every read
merge and forward at T4 and drop a release of that entry in the next cycle,
so it is neither added to the free vector nor kept. The pulse still reaches
the hazard tracking and the replay queue, which treat it as a CAM miss and a
wake-up.

A write-back release can be kept for one op until that op commits: the flush
step that waits for one (``flush_wait_i``), or the oldest parked miss that
found none. When both wait, the releases go to them in turns. A kept entry
stays out of the free vector, so an op that was already in T1-T3 when it was
kept cannot take it at T4 and parks if no other entry is free.

==================  =========  ==============================================================
Port                Direction  Meaning
==================  =========  ==============================================================
``mshr_freed_i``    in         MSHR *i* is idle from this cycle on
``wb_freed_i``      in         write-back entry *i* is idle from this cycle on
``flush_wait_i``    in         a flush step found no write-back entry and waits for one
``grant_flush_o``   out        one-cycle pulse from a flop, a release is now kept for that step
``maint_keeper_i``  in         the step on ``maint_i`` is the flush step the entry is kept for
==================  =========  ==============================================================

The op in T4 is the owner when an entry is kept and either it is a flush step
marked at issue and the entry is kept for the flush, or it is the replay of
the parked op it is kept for. The owner sees the kept index as its free
write-back entry, and every other op sees the free vector. The owner commits
as it would with a free entry, and it may take the kept entry or need none.
The keep ends with that commit. An entry that the owner did not take is
offered again in the next cycle together with that cycle's releases, because
parked ops may sleep on it. A release that is not kept is spare.

The parked candidate is the replay queue's oldest barrier when that entry is
a parked miss whose last park found no write-back entry. Only it can replay
next, so a kept entry never waits on a younger miss. An entry whose op is in
T4 is not a candidate, because its commit would come before the keep. A keep
for a parked op wakes it, and releases kept for an owner do not wake other
parked misses, since they could not take the entry.

``kept_only_for_owner_a`` checks that a kept entry is allocated only by its
owner, and ``owner_uses_kept_a`` that the owner allocates the kept entry and
no other. ``slc_tagpipe_alloc`` checks that an allocation takes a free or its
kept entry, that no free or kept entry is released, that a keep ends within
4096 cycles and that a flush grant follows a waiting step.

Write acks and events
---------------------

Every write outcome except ``OUT_PARK`` is acknowledged at commit on
``ack_o``: EXOKAY for a successful exclusive write, OKAY otherwise
(``OUT_EXCL_FAIL`` included). ``commit_o.ack_resp`` carries the same code.

One commit sends at most one install and one removal on ``occ_evt_o``.

- Install: ``OUT_RD_MISS``, ``OUT_WR_MISS_FULL``, ``OUT_WR_MISS_PARTIAL``,
  for the requester's partition.
- Removal: the valid victim of those outcomes, for the victim's partition,
  ``OUT_INSTALL_DROP`` of a line still held, and ``OUT_FLUSH_INV`` for the
  owner of the dropped line.
- Read hit: ``OUT_RD_HIT``.
- Read miss: ``OUT_RD_MISS``, ``OUT_RD_MISS_NOALLOC``, ``OUT_RD_MERGE`` and
  ``OUT_RD_FORWARD``. A park counts nothing, and the commit of its replay
  counts once.
- Hit and miss events carry the requester's partition.

Victim choice
-------------

The candidates are the ways of the requester's mask that are not
fill-pending. The lowest invalid candidate is taken if there is one, then
the lowest dead candidate of any owner (slc8 only). Otherwise a masked walk
of the PLRU tree picks the victim. Hits ignore the mask and never change the
owner of a line.

The 15 PLRU bits of a set form a heap. Node 0 is the root, node *n* has
children 2n+1 (the lower half of its ways) and 2n+2 (the upper half), and
nodes 7-14 each cover two ways. Bit *n* is node *n*.

- Walk: start at the root. At each node, if only one child subtree holds
  candidates, go there. Otherwise go to the upper child if the bit is 1 and
  to the lower child if it is 0. After four levels the leaf is the way.
- Update: for way *w*, the node at each level on the path to *w* is set to
  point away from *w*, to 1 if *w* lies in its lower half and to 0 if it
  lies in the upper half.

The PLRU is updated at commit for ``OUT_RD_HIT`` and ``OUT_WR_HIT`` (hit
way) and for ``OUT_RD_MISS``, ``OUT_WR_MISS_FULL`` and
``OUT_WR_MISS_PARTIAL`` (allocated way). Nothing else changes it except
initialization, which clears it. After reset the first victim of a full mask
with no invalid way is therefore way 0.

Replay queue
------------

The queue has 16 entries and an age order. A new request that parks takes
the lowest free entry and becomes the youngest. A replaying op keeps its
entry and age until it commits and, if it parks again, waits in the same
entry for its new event. Each entry waits for one event:

=============  ========================================
Wait           Event
=============  ========================================
WAIT_MSHR      that MSHR retires
WAIT_WB        that write-back entry is released
WAIT_LINE      that replay entry commits
WAIT_SET       any MSHR retires
WAIT_ANY_MSHR  any MSHR retires or a write-back release is spare, or an
               entry is kept for it
=============  ========================================

An entry parked on ``WAIT_ANY_MSHR`` or ``WAIT_SET`` is a parked miss. It
found no MSHR, write-back entry or way to allocate, and it competes with the
other parked misses for the next one that is released.

The replay CAM at T2 matches valid entries on the same line that are older
than the op (every entry for a new request), and T3 picks the youngest match
for ``WAIT_LINE``. Every parked line maps to this slice, so its low slice
bits follow from the rest through the slice hash. The CAM compares only the
bits above them (31 bits in slc8, 33 in slc2).

Issue order
~~~~~~~~~~~

We offer at most one entry to T0 in a cycle. Two rules pick it:

- An entry is ready when it is valid, not replaying and woken. A parked miss
  is ready only when no older entry is a parked miss or is replaying.
- The oldest ready entry is offered.

The second rule alone is not enough for misses. A release wakes every
waiting miss, only the first to reach T4 gets the entry, and the others park
again, usually not woken. If a younger miss were already replaying at that
point, it could take an MSHR released a few cycles later ahead of the older
one. With the first rule, parked misses replay one at a time in age order:

- A miss that is older but not yet woken holds back every younger miss,
  woken or not, until it replays.
- A miss in T1-T4 holds back every younger miss until it commits. If it
  parks again as a miss it keeps its age, so it stays ahead.
- An older op that is replaying for a line, an MSHR or a write-back entry
  may miss and park again as a miss, so it also holds back younger misses
  until it commits.

Because the pipe commits in issue order, no younger parked miss can then
allocate while an older parked miss waits. This holds for any pattern of
releases, several in one cycle or in adjacent cycles. Ops waiting for a
line, an MSHR or a write-back entry are not held back by waiting misses. If
such an op misses on its replay, it allocates like a new request, and if it
has to park it becomes a parked miss at its original age. New requests are
not ordered against parked ops, so a new request in T1-T4 can take an entry
released while a woken miss is still at T0.

The offer is a register. It is chosen a cycle ahead from the queue state and
the wake events, which come from registers, so the releases, the commit in T4
and the issue at T0, which settle last, are kept off the age compare:

- A commit changes only an entry that is replaying or free, so it never
  removes a candidate. Its wake-ups reach the queue from registers a cycle
  later: the release of an entry wakes its line waiters, and a park woken at
  commit (``park_woken_i``, or an event of its own cycle) wakes its entry.
  An entry that stops being a parked miss or replaying at a commit still
  counts as one in the next cycle.
- A release reaches the queue a cycle later. A release in the cycle before
  a park is covered by the park's woken flag.
- An issue leaves the next cycle without an offer. The issue does not enter
  the offer register, which is masked for that one cycle instead.

This puts the following bounds on throughput:

=============================================  ===================================
Case                                           Earliest offer
=============================================  ===================================
Woken by a release in cycle *c*                *c* + 2
Woken or released by a commit in cycle *c*     *c* + 2
Next replay after an issue in cycle *c*        *c* + 2
Next parked miss after a miss issued in *c*    *c* + 6, with T4 not held
=============================================  ===================================

Parked misses therefore replay at most once every six cycles. New requests
still allocate directly at their own commit, so the bound applies only to
misses that have already parked. Both rules are proved with four entries and
free inputs by the ``replay_age`` proof, and the same properties are
assertions in ``slc_replay``.

Request fields
--------------

Only what T1-T4 decide with rides the pipe: the line, write and full-line
flags, partition, no-allocate hint, exclusive flag and a 5-bit slot
(``req_t``). The fields that only the commit record and the data op need
(``req_fields_t``: beat mask, critical beat, hint, port, ID, read return slot
and write ack slot, 24 bits) come from ``slc_slice_req`` beside the request
and are written into the field table (``slc_tagpipe_fields``, 32 x 24 on a
regfile macro) when a new request issues at T0, under its slot:

- slots 0-15 are the lines of the write data buffer, which a write holds
  from its arrival until its data op is done;
- slots 16-31 are read slots. A new read takes the lowest free one at issue
  and gives it back when it commits without parking, so a parked read keeps
  its slot while it waits. The park credit of T0 admits a new request only
  while fewer than 16 ops are parked or new in T1-T4, so a read slot is always
  free when a read issues.

The table is read in every cycle that T3 holds an op, with the address taken
from the T3 op register, so the word is out in the op's first T4 cycle and is
held in a T4 register from the next. The commit record and the write ack
register the fields with the rest of the record, so every bit of
``commit_o`` and ``ack_o`` leaves a flop, and the read needs no logic in front
of the macro. Only the exclusive monitor needs the port and ID at T4, and it
reads the held copy, so an exclusive op commits no earlier than its second
T4 cycle.

The launch of a read hit (below) needs the critical beat in the first T4
cycle, a cycle before the table gives it. Each read slot therefore keeps its
critical beat in a flop as well (16 flops), written when the read issues and
selected with the slot of the op in T3. The selected bit moves into a T4 flop
with the op. A parked read keeps its slot, so its replay finds the beat there.
The table still supplies the critical beat of the commit record.

Read hit launch
---------------

``launch_o`` (``data_launch_t``) lets the data unit start the first bank
access of a read hit at T4, one cycle before the commit record reaches it.

=========  ================================================================
Field      Value
=========  ================================================================
``valid``  an op is in T4, it is a read (not a replayed write, a maintenance step
           or an install), it is not exclusive, its T3 lookup hit a valid way, and
           T4 committed no data op in the cycle before, a rewrite or a scrub aside
``set``    set of that op
``way``    hit way of its lookup record
``beat``   its critical beat
=========  ================================================================

``valid`` is one AND of two flops: a read hit flag loaded with T4 from the
T3 lookup, and the flag of the last commit. The other fields are the T4 op,
lookup record and critical beat flops. No decision logic of T4 lies in the
path, because the launch reaches the bank group registers
of the data unit in the same cycle. A data op is a commit that the data unit
queues: a dirty victim, ``OUT_RD_HIT``, ``OUT_WR_HIT``, ``OUT_WR_MISS_FULL``,
``OUT_WR_MISS_PARTIAL``, ``OUT_WR_MERGE``, ``OUT_WR_AROUND``,
``OUT_EXCL_FAIL``, ``OUT_INSTALL``, ``OUT_RCW`` and a walk step with a scrub.
The last two only read a line and write back its corrected words, and a
launched read may pass them in the data unit (Data array notes, T4 launch),
so they leave ``valid`` as it is.

``read_ahead_o`` is a flop that is set for one cycle after a cycle in which a
non-exclusive read request was at T0 (on ``req_i``), in T1 or in T2. The data
unit registers it again and holds back the start of a rewrite or scrub while
it is set, so that the bank slot before the read's launch stays free.

``valid`` is high in every cycle that such an op stays in T4, including the
cycles in which it does not commit. It is also high for a read whose tag hit
but which commits as a merge, a forward or a park. The data unit decides
alone whether to take a launch, and it keeps the beat only when the commit
record of the next cycle is ``OUT_RD_HIT`` with the same set, way and
``crit_beat``. A commit record always belongs to the op that was in T4 in the
cycle before, so the match is exact and the tag pipeline takes no answer
back. The commit record of a launched read is the same as without a launch.

Exclusive reads are not launched. They spend their first T4 cycle waiting
for the port and ID from the field table, so a launch in that cycle could
never be kept.

Exclusive monitor
-----------------

``slc_excl`` holds eight reservations of port, ID and line. It is looked up
at T4 with the port and ID from the field table, so the check is exact
against the table as it stands at commit. One compare per entry and field
serves the check of an exclusive write, the entry an exclusive read
replaces and the entries a write clears. The lowest slice-index bits of a
line follow from the others within a slice, so they are not stored. The
entries are kept in age order by position, entry 0 the youngest: a new
reservation enters at entry 0 and the younger entries move one place down
over the one it replaces.

- An exclusive read (any read outcome other than a park) sets the entry of
  its port and ID, or a free entry, or replaces the oldest entry when all
  eight are in use. The entry set becomes the youngest.
- Every write outcome that writes (``OUT_WR_HIT``, ``OUT_WR_MERGE``,
  ``OUT_WR_MISS_FULL``, ``OUT_WR_MISS_PARTIAL``, ``OUT_WR_AROUND``) clears
  every reservation on its line, from any port.
- An exclusive write succeeds only with a live entry for its port, ID and
  line. ``OUT_EXCL_FAIL`` leaves the table unchanged.
- Evictions do not touch the table.

``commit_o.excl`` is set for every exclusive op, so the data path answers an
exclusive read EXOKAY.

Tag errors
----------

A bad entry is corrected in an extra T3 cycle of its own, as described under
Set storage, so an op whose set has k bad ways commits k cycles later. The whole
set is rewritten by the op's own set write, whatever its outcome. A corrected check bit is rewritten
as well. An uncorrectable entry is treated as invalid and written back
invalid in the same way. It sends no removal,
pulses ``occ_evt_o.inexact`` and is reported as ``ERR_TAG_UE``. One error
event is sent per op, for the lowest uncorrectable way or else the lowest
corrected way, with the set, way and 7-bit syndrome. The line field of a tag
error event is zero. Initialization steps read nothing and report nothing.

Initialization
--------------

After reset ``slc_maint`` issues one ``OP_INIT`` step per set, 1024 in
all, which commit ``OUT_INIT`` and write the set as 16 zero entries (a valid
SECDED code word) and the PLRU as zero. ``init_done_o`` rises eight cycles
after the last step is accepted.

Maintenance ports
-----------------

================  =========  ================================================================
Port              Direction  Meaning
================  =========  ================================================================
``maint_i``       in         step with ``op``, ``set``, ``urgent``, ``scrub`` and ``scrub_way``;
                             ``urgent`` is read also while ``maint_valid_i`` is low
``flush_sel_i``   in         active flush selector, stable for the whole flush (``start`` unused)
``pass_start_o``  out        one-cycle pulse from a flop, in the cycle after the walk step of
                             set 0 moved from T3 to T4 (zero in slc2)
``tables_i``      in         ``epoch`` and ``armed`` are read at T3 with the masks
================  =========  ================================================================

The epoch view (``E_cur``, ``E_prev`` and the walker pointer ``P``) is held
in ``slc_tagpipe``. A pass starts when the walk step of set 0 moves from T3
to T4: the epochs the lookup read for it in that cycle become ``E_cur``, the
old ``E_cur`` becomes ``E_prev`` and ``P`` is cleared. Walk commits then move
``P`` on. Every set but 0 keeps its view across the start, because its view
moves from ``E_cur`` to ``E_prev``, which then holds the same epochs, and a
request of set 0 behind that step takes the walked view. A walk step behind
the one of set 0 thus reads the new pair without forwarding.

Commit trace
------------

The RTL has no trace port and no cycle counter. The benches build the
commit record with a monitor (``tb_commit_mon`` in ``dv/top/tb_commit_mon.sv``,
with the record type ``trace_t`` in its package ``tb_trace_pkg``), which is
bound into every ``slc_tagpipe`` instance. It takes most fields from
``commit_o``, samples at the commit whether a valid line was evicted, its
owner and the stamp left in the way, samples the partition tables when the op
moves from T3 to T4 (the cycle in which the lookup reads them), and stamps
each record with its own cycle count. The record appears in the cycle after
the commit, with ``commit_o``, and has one entry per commit, parks, installs
and initialization steps included.

============  ==========================================================
Field         Value
============  ==========================================================
cycle         monitor's cycle count in the commit cycle
slice         ``slice_index_i``
op, outcome   as on ``commit_o``
line, set     line of the op and its set, the processed line of a flush step or the
              scrubbed line of a walk step (for initialization steps and for
              maintenance steps that name no line, only the set field of the line
              is set)
way           hit, allocated, merged, installed, flushed or scrubbed way (zero where none)
part          requester's partition, the installing MSHR's partition, or the owner of
              the line a flush step processed
victim_valid  a valid line was evicted, or dropped by a flush step
victim_dirty  the victim or flushed line went to a write-back entry
victim_line   line of the victim or of the flushed line
victim_part   partition of the victim or of the flushed line
tbl_version   version of the partition tables read at T3
epochs        global epochs read at T3 (zero in slc2)
armed         armed flags read at T3 (zero in slc2)
stamp         stamp left in ``way`` when the outcome names a way that is valid after
              the commit (hit, allocation, merge, install, rewrite,
              ``OUT_FLUSH_CLEAN``, a scrub), else zero; always zero in slc2
again         flush step: the set must be visited again
scrub         walk step: a scrub was queued
============  ==========================================================

Testbench
---------

The unit testbench (``dv/unit/tagpipe``) issues the initialization, walk
and flush steps itself, so it does not depend on ``slc_maint``, and models
the MSHRs, write-back entries and free lists. It reads the commit monitor's
record, drives each request with its fields, and gives every write a line of
the write data buffer that is not held by another write in flight. Its reference model applies
the outcome table, the victim order, the PLRU encoding, the stamp and
restamp rules and the flush table above to every commit. It rebuilds the
epoch view from the walk commits and the tables it drove, and checks
outcome, way, MSHR and write-back index, victim, events, acks, stamps,
``again``, ``scrub`` and per-line commit order. The CAM models see a commit
one cycle late, as the real units do. At every commit it also checks the
launch of the commit cycle and of every earlier T4 cycle of the same op
against its own view: a launch with the set, the model's way and the
request's critical beat for a non-exclusive read whose line is in the
model's tags, and no launch for any other op.

The model holds the free vectors and the kept entry with the timing of the
tag pipeline and drives the CAM answers registered, a cycle after the
lookup. It keeps releases for the candidate parked miss in every test and,
in the ``keep_*`` tests, for the waiting flush step, gives the kept entry to
the owner alone, expects every other op to park, and checks the end of the
keep at every commit and ``grant_flush_o`` in every cycle. The MSHR and
write-back limits of a test are set by clearing entries past them in the
tag pipeline's free vectors. A release that the model sends in the cycle
that ``commit_o`` carries a read merge into the entry or a forward from it
leaves the entry busy and closed, as the units do, and the model releases it
again later. The random tests withdraw install, rewrite and
maintenance offers at random, and the bench counts the landed ops each
landing issued. Every test ends by comparing the
whole tag array with the model and by checking that every stored word is a
clean codeword, with check bits from the package encoder function
(``tag_check``). In every cycle after which a RAM carries no
read, the testbench overwrites that RAM's output with random data (for the
tag array, every wrapper but the one read).

====================  ============================================================
Test                  Covers
====================  ============================================================
random_set            one set, 24 lines, disjoint masks and an empty mask, 4 MSHRs
random_sets           four sets, table changes, 20% data stalls, every landing used
o1                    read of a dirty victim right behind its eviction
o2                    write stream on a line across its fetch-and-merge install
o3                    partial write parked on full MSHRs, full-line write behind it
l2                    replay queue filled with new requests still arriving
l8                    partition masks changing every cycle during a miss stream
excl                  exclusive pairs against plain writes, table replacement
ecc                   injected correctable and uncorrectable tag entries
ecc_multi             two corrected ways in one set, then a corrected way with an uncorrectable one
ecc_shared            two, then three bad ways of one set (an uncorrectable one between two
                      correctable ones), with a read of another set right behind it that is
                      clean or has a correctable way of its own; each op reports its own error
bandwidth             read hits over 64 sets, rate must reach 0.25 per cycle
held_t2               hits and misses over 72 sets with half of the commits refused, ops held in T2
ord_o1                ORD-O1 stimulus: read behind a no-allocate write of its line
ord_o2                ORD-O2 stimulus: partial write swept over 32 cycles around an install
ord_o3                ORD-O3 stimulus: read issued behind a write parked on a no-allocate MSHR
ord_l2                ORD-L2 stimulus: fifteen parked ops, then two reads in consecutive cycles
targets_full          read behind a full target list parks once until its MSHR frees
decay_victim          invalid way before the lowest dead way, PLRU when no dead way is a candidate
decay_off             decay off or not armed: no dead line, then armed: lowest stale way
decay_alias           untouched line stays dead over eight steps, touched lines stay live
decay_stale_hit       read and write hits rewrite a stale stamp, not for a decay-off owner
decay_random          random traffic over three sets while epochs step and passes run
walk_scrub            scrub queued only for valid ways that are not fill-pending
walk_priority         walk steps on schedule wait for idle slots, urgent ones go first
walk_last             a walk step on schedule lands under a request stream with no step behind
                      it and goes first once ``maint_i.urgent`` is high with no step on offer
walk_restamp_behind   slc8: a request of each of seven kinds (hits on restamped, dying and live
                      lines, allocating read miss, write hits, full-line write miss) accepted
                      1 to 8 cycles after a restamping walk step of its set, victims steered
                      to dead ways; the restamps, the request's stamp and the victim are checked
walk_error_behind     a correctable tag error planted in a full set, then its walk step and a
                      request of the set 1 to 8 cycles later; exactly one error event, carried
                      by the walk step, and the corrected set in the array
flush_clean           CLEAN by partition, range and way over four mixed sets
flush_inv             INV by partition, range and way over four mixed sets
flush_clean_inv       CLEAN_INV by partition, range and way over four mixed sets
flush_range           range edges, size 0 and a range past the top of the address space
flush_nowb            no free write-back entry: steps skip with ``again`` until one frees
launch                read hits, misses, writes, exclusive reads and walk steps under 30% data
                      stalls; at least 500 launched hits, both beats, launches in stalled
                      T4 cycles and launched reads that did not hit
keep_flush            a flush step that found no write-back entry gets the next release,
                      stash writes with dirty victims already in T1-T3 park, and the marked
                      step takes the entry
keep_replay           the next release is kept for a read miss parked on a dirty victim,
                      stash writes with dirty victims pass it and park, and it takes the
                      entry on replay
keep_alternate        with the flush step and the parked miss both waiting, the first
                      release goes to the flush and the next to the miss
alloc_mshr            one MSHR: read misses reach T4 in consecutive cycles, the second parks,
                      and an MSHR is taken in the cycle after its release
alloc_wb              one write-back entry: write-arounds reach T4 in consecutive cycles, the
                      second parks, and a kept release is taken by its parked owner
release_race          releases sent with a read merge into a no-allocate MSHR or a forward
                      from a write-back entry on ``commit_o`` (half of them forced), which
                      keep the entry busy until its next release
====================  ============================================================

The ``ord_*`` tests replay, at the unit level, the counterexamples of the
Murphi models given in the Slice ordering, merging and replay notes. The
bandwidth test measures about one read hit per cycle.

Mask compliance proof
---------------------

``bash dv/formal/prove.sh mask`` runs ``dv/formal/mask.sby``, a full proof
(ABC PDR) on the unit that owns the victim choice: the T3 lookup with
``slc_repl``, which reads the tables once and holds its record for T4, and
the commit decision that allocates from it, at the slc2 size with stamps on.
The harness (``dv/formal/mask_harness.sv``) leaves every input free except
the rules of the T4 stage (an op moves in only when T4 is empty or commits,
and only an op in T4 commits) and samples the requester's mask itself when
the op moves into T4. It proves that every allocation lies in that mask, and
in the mask kept in the lookup record, which is the form of the RTL
assertion ``victim_in_mask_a`` that the simulations check at every commit.
