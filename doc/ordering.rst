Slice ordering, merging and replay
==================================

Each slice serializes every operation on a line at its commit point, stage T4
of the tag pipeline. These notes give the rules the tag pipeline, the MSHRs,
the write-back buffer and the replay queue follow so that a slice never
commits two operations on one line out of order, never returns stale data and
never holds two copies of one line. The rules are model-checked in Murphi
(``make model``), and the results and the directed tests that follow from
them are at the end.

Pipeline and visibility
-----------------------

The tag pipeline has five stages.

========  ==========================================================================
Stage     Work
========  ==========================================================================
T0        Issue one op: a scheduled set write first, then an install, a replay, maintenance, a new request
T1        Tag and PLRU read, CAMs of the MSHRs, write-back entries and replay queue on the line address
T2        Tag SECDED check and correction
T3        Tag compare, hazard results, victim candidates, partition table read
T4        Commit: decision, allocations, set write scheduled, PLRU write, data op queued
========  ==========================================================================

State is read at T1 and written at T4. We do not forward T4 results to T1-T3.
Instead, T0 holds any op (new request, replay, install or maintenance) whose
set equals the set of an op in T1, T2, T3 or T4, or the set of a set write
that was scheduled at T4 and not yet performed. A scheduled set write is
performed in the next tag slot, ahead of everything else at T0. Every T4
decision on a line or set (set write, PLRU update, MSHR or write-back
allocation, park, MSHR close) is therefore seen by the T1 read of every
younger op on that set. The hold is per set, so T0 passes over a held op and
issues the next eligible op on another set. A walk step holds no new request
of its set, because it changes nothing that a request reads but its own set
write and the walker pointer, which the tag pipeline gives to the request
(tag pipeline notes, Hazards and holds).

Three things change state without passing through the pipe: MSHR retirement,
the B response of a write-back, and fill arrival. T4 re-checks them live.

- The number of free MSHRs and free write-back entries is taken at T4.
- An op that would park waiting for write-back entry *i* parks already woken
  if *i* was freed after its T1 read.
- An MSHR match found at T1 holds at T4 only if that MSHR is still open. A
  no-allocate MSHR can retire between T1 and T4, and the op is then decided
  as if the CAM had missed. The T1 tag read is still current because of the
  set hold.

Outcomes at commit
------------------

T4 checks the cases below in order and takes the first that applies.

==  ==============================================  ===============================================================
#   Case                                            Action
==  ==============================================  ===============================================================
1   An older parked op on the same line             Park behind it (waits for the line to be released)
2   Line in an open MSHR, read                      Join the target list (at most 4 targets), else park on that MSHR
3   Line in an open MSHR, write                     Merge into the line buffer while the MSHR has no read targets, else park on that MSHR
4   Line in a write-back entry, read                Forward if the whole line is buffered, else park on that entry
5   Line in a write-back entry, write               Park on that entry until its B response
6   Read hit                                        Data read queued, PLRU touched
7   Write hit                                       Data write queued, dirty set
8   Read miss, normal or stash hint                 MSHR, victim, new tag written fill-pending in the same set write
9   Read miss, no-allocate                          MSHR with no victim, never installed
10  Full-line write miss, normal or stash           Victim evicted, line installed dirty in the same set write, no MSHR
11  Partial write miss, normal                      As a read miss with the new tag dirty and the data merged into the MSHR line buffer
12  Write miss, no-allocate                         Write-around through a write-back entry with strobes
==  ==============================================  ===============================================================

The MSHR CAM wins over a tag match on the fill-pending way, so case 2 and 3
come before the hit cases. A miss that allocates takes every resource it needs
in the same commit or none of them.

==============================================  ===============================================
Miss that cannot complete                       Replay entry waits for
==============================================  ===============================================
No free MSHR                                    Any MSHR freed
Target list full                                That MSHR freed
Write to an MSHR that has read targets          That MSHR freed
No way in the mask that is not fill-pending     The lowest open MSHR on a way of the mask freed
Dirty victim and no free write-back entry       The lowest busy write-back entry acked
No-allocate write and no free write-back entry  The lowest busy write-back entry acked
Line in a write-back entry                      That entry acked
Older parked op on the line                     That op committed
==============================================  ===============================================

The victim is chosen among the ways of the requester's mask that are not
fill-pending: an invalid way first (lowest way), then tree PLRU. A dirty victim
is read into its write-back entry by a data op queued at the same commit.
Hits ignore the mask. A read with the stash hint is treated as normal.

Merging and install
-------------------

Reads that join an MSHR see every write merged before them, because a write
merges only while the MSHR has no read targets. One line buffer per MSHR is
therefore enough to return commit-order data.

When the last fill beat is in, the MSHR requests an install op. It passes
T0-T4 under the same set hold. At its commit the MSHR is closed, which means
it no longer matches the CAM, and the data array write of the merged line is
queued. Ops on the line that commit after the install take the hit path, and
their data ops queue behind the install's write. An MSHR retires after its
data write and every target response have left. A no-allocate MSHR never
installs and stays matchable until it retires.

Data ops (hit reads, hit writes, victim reads, install writes) are performed
in commit order for any one line. A victim read therefore always sees the last
write before the eviction, and a write acked at commit is never overtaken.

Replay queue
------------

The replay queue holds at least 16 entries per slice in age order. Each entry
waits for one event from the table above. When several entries are woken the
oldest replays first. A replaying op keeps its entry and its age until it
commits, and if it must park again it goes back to waiting in the same entry.
Ops on other lines keep flowing past parked ops.

Entries are admitted by credit at T0. A new request issues only while the free
replay entries exceed the number of new requests in T1-T4, because any new
request may park and nothing else takes an entry. Replays already own their
entry, and installs never park. A full queue therefore stops only new
requests, while installs and replays continue.

Memory ordering
---------------

Memory may return fills and write-back B responses in any order across IDs.
The slice never has a read and a write, or two writes, to the same line
outstanding at memory. A line with a write-back entry, including a
write-around, is never fetched or written again until its B response, because
every op on it parks. Writes are acked at commit.

Exclusive accesses, error responses, poison, maintenance and decay are outside
the scope of these rules.

Decisions made in the rules
---------------------------

The rules of record leave some details open. We settled them as follows, and
the models check the rules with these choices.

- T4 checks an older parked op first, then the MSHR CAM, then the write-back
  CAM, then the tags (the order of the outcome table).
- T0 priority is a scheduled set write, then an install (lowest MSHR), then
  the oldest woken replay, then a new request. A candidate held by the set
  hold does not block a candidate on another set.
- A set write takes the tag slot of the cycle after its commit, so T0 issues
  nothing in that cycle. A commit writes the set when a tag, valid or dirty
  bit changes (miss allocation, full-line install, first write to a clean
  line, first merge into a read-miss MSHR).
- The fill-pending state of a way is held by the MSHR CAM. The install clears
  it at its commit and needs a set write only if the tag changes.
- Only new requests count against replay credits. Replays own their entry and
  installs never park.
- A wake-up that arrives while the op is replaying in T1-T4 is dropped. The
  op decides at T4 on live MSHR and write-back counts, so nothing is lost.
- Hits ignore the allocation hint as well as the mask. A no-allocate read hit
  is a read hit and a no-allocate write hit is a write hit.
- A write-around entry holds strobed data and never forwards to a read.
- The first write merged into a read-miss MSHR sets the dirty bit with its own
  set write.

Model checking
--------------

Two Murphi models in ``dv/model`` check these rules, and ``make model`` runs
them with Rumur, outside CI. Both are built at the smallest size at which
requests collide.

The message model (``slc_msgs.m``) commits each request atomically and keeps
every message that does not pass through the pipe as a separate step: fill
arrival, install, MSHR retirement, victim read, memory write and B response.
Memory performs fills and write-backs in any order across IDs. A message that
a state does not expect fails an assertion.

The pipeline model (``slc_pipe.m``) steps T0-T4 one clock edge at a time. An
op takes a copy of the set, the PLRU bits and the three CAM results when it
enters T1 and decides at T4 from that copy. Only the free counts and the
liveness of the MSHR and write-back entry it found are taken at T4. Fills,
retirements and B responses may happen between any two edges. At every commit
the model asserts that the state read at T1 is still current, which shows that
the set hold alone is enough to make every T4 decision visible. The model has
no walk steps.

==========================  ============================  ============================
Size                        Message model                 Pipeline model
==========================  ============================  ============================
Lines                       2 in one set                  2 in set 0, 1 in set 1
Ways                        2                             2 per set
Requesters and masks        0: way 0, 1: ways 0-1         0: way 0, 1: ways 0-1
Ops in flight               1 per requester               1 for requester 0, 2 for requester 1
Ops per requester           3                             2
MSHRs, targets              2, 2 targets                  2, 2 targets
Write-back entries          1                             1
Replay entries              2                             2
==========================  ============================  ============================

Both models issue five kinds of op: read, no-allocate read, partial write,
full-line write (normal or stash hint) and no-allocate write.

Both models check the same properties:

- Ownership: no line in two ways, no line in two open MSHRs, and every
  fill-pending way belongs to an open MSHR.
- Data: writes and reads carry version numbers. Every read returns the latest
  version committed before it, a fill returns the version current when its
  MSHR was allocated, and the copy that owns a line (way, MSHR line buffer,
  write-back entry or memory) always holds the latest version.
- Order: no op commits while an older op to the same line is parked, and the
  slice never has a read and a write, or two writes, to one line outstanding
  at memory.
- Deadlock: the requesters have a fixed budget, so every run ends. A state
  with work left and no step that changes it is a deadlock.
- Replay queue: a park with no free entry is an error.

Each model also has cover points for every park reason, a repeated park, a
park already woken, a read joining an MSHR, a write merge, forwarding from a
write-back entry and a dirty eviction. A cover point that is never hit fails
the run.

What the models leave out:

- exclusive accesses, error responses, poison, ECC and the data bank timing
  (data ops are performed at commit, which rule 7 makes equivalent for one line);
- maintenance, the walker, decay and dead-line victims, and partition table
  commits (masks are fixed);
- tree PLRU beyond two ways, beat masks and critical-beat order;
- the target list limit of 4 (the models use 2, and no cover point shows the
  full-list park on its own);
- the retirement bound, port reordering and the ID pools of the memory ports.

The review findings O1, O2, O3 and L2 each have a switch in the models
(``FIX_O1``, ``FIX_O2``, ``FIX_O3``, ``FIX_L2``, all true by default). With O1
or O3 removed, the set hold is replaced by forwarding of every T4 result except
the write-back allocation (O1) or the park (O3). With O2 removed, an install
leaves its MSHR matchable until it retires. With L2 removed, a new request
issues whenever the replay queue is not full. ``make -C dv/model variants``
builds each variant and passes only if the checker reports the expected
counterexample.

Results
-------

The models found no fault in the rules with the decisions above. Every
variant with a fix removed fails with the expected counterexample.

We measured with the targets that ``make model`` runs, four at a time
(``make -C dv/model -j4 all``), on 8 cores that other jobs were loading at the
time (load average about 20). The variants are searched on one thread, so each trace is a shortest one.

===============  ==========  ========  ==============================================
Run              States      Time      Result
===============  ==========  ========  ==============================================
slc_msgs         4,585,406   79 s      No error
slc_pipe         13,645,898  164 s     No error
slc_msgs-O2      2,108       < 1 s     Latest write held by the owning copy fails
slc_pipe-O1      10,684      1 s       Read and write to one line at memory
slc_pipe-O2      3,184,545   229 s     Latest write held by the owning copy fails
slc_pipe-O3      599,096     63 s      Op committed ahead of an older op to the same line
slc_pipe-L2      421,986     24 s      Replay queue overflow
===============  ==========  ========  ==============================================

The pipeline model was first run with two ops in flight for both requesters.
It passed with 24,496,605 states in 151 s on an idle machine, and we cut
requester 0 down to one op in flight to keep the run well inside five minutes
on a loaded one. Every counterexample above is still found at the cut size.

Directed tests
--------------

Each counterexample is a directed top-level test. The addresses are line
addresses of slice 0. A and B are in set 5 (tags 1 and 2) and C is in set 6
(tag 1). Port 0 uses partition 1 with way mask 16'h0001, and port 1 uses
partition 2 with mask 16'h0003. Every request is one 64 B line unless noted,
and "next cycle" means the next line op the port presents to the slice. The
testbench reads every line back at the end and checks the commit log order
against the reference model. Where the block has more MSHRs, write-back
entries or replay entries than the model, the test first fills them as stated.

ORD-O1 (write-back allocation seen by a younger read)

1. Port 0: write A with hint no-allocate and strobes on bytes 0-3. Memory holds
   its B response.
2. Port 1, next cycle: read A.
3. Memory returns the B response after 200 cycles.

Expected: the read parks until the B response, then misses and fetches A from
memory. The read returns the written bytes, and the memory model never sees a
read of A while the write of A is outstanding. With the fix removed, the read
fetches A while the write-around is outstanding and can return the old bytes.
The same check applies when a read miss on B evicts dirty A at T4 and a read
of A follows in the next cycle.

ORD-O2 (install closes the MSHR)

1. Port 0: read A. Memory returns the fill after 100 cycles.
2. Port 1: partial write of A (bytes 0-7) timed to reach T0 in the first cycle
   the set hold allows after the install of A; sweep the issue cycle over the
   32 cycles around the fill.
3. Port 1: read A.

Expected: every write that reaches the slice after the install commits takes
the hit path, and the final read returns its bytes. With the fix removed, the
write merges into the MSHR after the install has queued the data write and is
acked, and the final read returns the old line.

ORD-O3 (a park seen by a younger op)

1. Port 0: no-allocate read of A. Memory holds the fill.
2. Port 1: partial write W of A (bytes 0-7). It parks, because the MSHR of A
   has a read target.
3. Port 1, two cycles after W, while W is still in T1-T4: read R of A.
4. Memory returns the fill of A.

Expected: R parks behind W, W commits when the MSHR retires, and R commits
after W and returns W's bytes. With the fix removed, R joins the MSHR ahead of
W and returns the old line. The review's case (W1 partial write parked with
every MSHR busy, W2 full-line write of the same line right behind it) is the
same rule and is run as a second stimulus: 24 partial write misses to other
lines in other sets hold every MSHR first, with their fills held.

ORD-L2 (replay credit)

1. Memory holds every B response until step 5.
2. Port 0: write-around writes (hint no-allocate) to 16 lines of other sets,
   which take every write-back entry, then a no-allocate write of A.
3. Port 1: a no-allocate write of C, which parks waiting for a write-back
   entry. Park 14 more ops the same way so that 15 of the 16 replay entries
   are used.
4. Port 0 reads A, and port 1 reads C in the next cycle.
5. Memory returns the B responses in reverse order.

Expected: the read of A issues and parks, and the read of C is not issued
until a replay entry is freed after the B responses. No op is lost or hangs,
and every read returns the latest write.
With the fix removed, both reads issue, the second to reach T4 finds no
replay entry, and the pipe stops.
