Top-level test plan
===================

The top-level testbench drives ``slc_top`` through its ports and checks
every decision the block makes against a transaction-level reference model
written from the interface specification, the register map and the tag
pipeline notes. It never looks inside the design. There are two views below
the ports. The commit record that a monitor bound to each slice's commit point
builds tells the model the order in which each slice committed its line ops.
A probe bound to each ``slc_maint`` records, from its maintenance ports, when
the walker offers the walk step of set 0 of each pass and when
``walk_late_o`` pulses, which gives the model the pass timer. Expected values
come from the model and the data image, never from the design.

Environment
-----------

Every top-level test runs on one testbench, ``tb_top`` in ``dv/top``. The
smoke, performance and design review tests are lines of one list
(``dv/top/tests.txt``), and one binary per variant holds all of them.
``+test=NAME`` selects the test and further plusargs set its shape. The
variant is chosen with ``+define+SLC_VARIANT_SLC2``, which sets the
``VARIANT`` parameter of ``slc_top``.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Role
   * - Requesters
     - ``tb_requester.sv``
     - one AXI4 master per request port, driven from submission queues;
       random gaps on AW, W and AR and random RREADY and BREADY, and
       optional stall runs of many cycles on RREADY, BREADY and WVALID
   * - Memory
     - ``tb_memory.sv``
     - one AXI4 slave per memory port with programmable latency, random
       ready and valid gaps on every channel, reordering across IDs,
       injected SLVERR and DECERR on reads and writes, poison per 64-bit word,
       held or youngest-first responses for the ordering cases, and counts
       of reads per line and of fills in flight
   * - Registers
     - ``tb_top.sv``
     - APB4 driver and the software tasks ``slc_part_set``, ``slc_commit``,
       ``slc_occupancy``, ``slc_hits`` and ``slc_misses``
   * - Reference model
     - ``tb_model_pkg.sv``
     - tags, partition tables by version, tree PLRU, MSHRs, write-back
       entries, parked ops, reservations and counters, fed from the trace
   * - Data image and bursts
     - ``tb_pkg.sv``
     - flat image of every line (data and poison per word), memory contents,
       burst split into line ops, slice hash, figure lines
   * - Tests
     - ``tb_tests.svh``
     - requester models (CPU cluster, GPU, I/O stash) and the tests below
   * - Stress tests
     - ``tb_tests_stress.svh``
     - the ``top_stress_*`` tests on the slice's queues and tables
   * - Read queue tests
     - ``tb_tests_queue.svh``
     - the ``top_read_queue_*`` tests on the crossbar read queue and the
       port's return order
   * - Flush release and walker tests
     - ``tb_tests_flush.svh``
     - flushes that wait for write-back releases among misses, and the walker
       pass timer
   * - Walker probe
     - ``tb_walk_probe.sv``
     - pass starts, late pulses and the 1,024th walk commit of each pass from
       ``slc_maint``, the first offer and the take of every walk step, and
       why the walk step of set 0 waits at the tag pipeline
   * - R port probe
     - ``tb_commit_mon.sv``
     - the last R beat of every read burst at the request ports

The reference model and the data image are the only source of expected
values. No test keeps its own copy of memory or its own scoreboard, and the
smoke and performance tests are checked beat by beat like every other test.

The requester models are tasks that submit bursts:

- The CPU cluster issues reads and writes of every size, INCR, WRAP (critical
  word first) and FIXED, narrow and unaligned, on eight IDs, with sparse
  strobes, WUSER poison and exclusive pairs on a further four IDs.
- The GPU streams 512 B INCR reads and writes.
- The I/O stash agent writes full lines and partial lines with the stash
  hint, and mixes in no-allocate writes and reads.

Figures
~~~~~~~

A test that measures a target prints one line per figure, for example::

   FIGURE read_hit_latency_32b 16 cycles target <= 16

The line gives the figure's name, its value and unit, and the target from
the requirements (``none`` where the requirements set no figure). The name
carries the shape of the stimulus, such as the burst size, the start offset
and the address pattern. The test fails when the value misses its target.
``make test`` collects the lines of every test into
``build/<variant>/figures.txt``, each with its test name and seed.

Shared tests
~~~~~~~~~~~~

Tests that measure the same thing run one implementation with different
plusargs:

- ``hit_bandwidth`` serves ``top_hit_bandwidth`` (128 B reads over line
  pairs), ``perf_read_bw``, ``perf_read_bw_32b`` and ``perf_read_bw_offset``
  (a sweep over 256 lines per port with 8 IDs and four reads queued ahead of
  AR), and ``top_beat_mask_bandwidth``.
- ``hit_latency`` serves ``top_hit_latency`` and ``smoke_latency`` (one bus
  beat) and ``perf_latency`` (64 B reads).
- ``memory_bandwidth`` serves ``top_memory_bandwidth`` (128 B reads, memory
  latency 140 to 160, 40 reads open per port) and ``perf_mem_bw`` (64 B
  reads, latency 150, open reads left to the block).
- ``isolation`` serves ``top_isolation`` and ``perf_isolation``.

Where two names carry the same plusargs (``smoke_latency`` and
``top_hit_latency``, ``perf_isolation`` and ``top_isolation``), the runner
runs the line once and reports both names from that run.

Write, forward and fill throughput
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification gives a throughput target for read hits and for the
memory ports (interface specification, Performance), and none for write
hits, for forwarded beats or for MSHR beats at a request port.
``perf_write_bw``, ``perf_forward_bw`` and ``perf_fill_bw`` therefore print
their figures with target ``none`` and fail only on data, outcomes and
memory traffic.

``perf_writeback_bw`` is held to the memory target of one write beat per
cycle per memory port. Its stream offers twice that rate in dirty victims,
and by their own notes the units on the way are faster than the port:

- A slice performs one data access per cycle, so a victim read and its
  full-line write take four cycles. Four slices share a memory port in
  slc8 and two in slc2, so each slice must deliver one line every eight
  cycles in both variants.
- ``slc_wb`` sends one beat per cycle, and each memory port moves one beat
  per cycle.
- The 16 write-back entries of a slice cover 128 cycles at one line every
  eight cycles. The latencies in the notes put the round trip from the
  commit to the release, seven cycles after B, at about 35 cycles with B
  after 8.

The test fails when a memory port takes fewer W beats than the cycles of
the window less the beats of one line, which the window edges can cut.

A read finds the full line of a write-back entry only while the forward
queue of its slice holds at most two reads, and otherwise parks until the
entry frees (MSHRs and write-back entries, Forwarding). With B held that is
the end of the test, so the forward stream keeps at most three reads open
per slice over all ports. This cap, not the slice, sets the all-port and
one-slice figures: three 64 B reads per AR-to-last-R latency. It also
hides the spare entry of the response queue, which limits one port to one
beat every two cycles from one slice. In slc8 that is 16 B per cycle, which
would take about six reads open to one slice, twice the cap. In slc2 it
equals the port's own 16 B per cycle.
The ports take the cap in port order within a cycle, so in slc2, whose
two slices allow six reads, port 0 gets about two thirds of them.

We ran the four tests in both variants at seeds 11, 1 and 2 (``make test
VARIANT=slc8 SEED=11 TESTS='@(perf_write_bw|perf_writeback_bw|perf_forward_bw|perf_fill_bw)'``,
``make seeds VARIANT=slc8 SEEDS="1 2"`` with the same tests, and the same
for slc2), and every run passed. The figures at seed 11 are in the README.
Only the fill figures changed with the seed: with every port reading by
up to 1.1 B per cycle in slc8 (63.6 to 64.7, above the memory ports'
64 because R beats at the ports lag the memory window) and 0.3 in slc2,
and from one port by 0.1 in slc2.

The fill stream uses allocating reads, so each line is also installed,
which occupies the data path for about seven cycles. Four slices then
install about 0.57 lines per cycle against the 0.5 that a memory port
delivers, and the two slc2 slices 0.29 against 0.25. That margin rests on
an approximate figure, so ``perf_fill_bw`` prints the memory read rate
without a target.

How the model is fed
~~~~~~~~~~~~~~~~~~~~

When a burst is handshaked, the testbench splits it into line ops as the
interface specification gives (one per line touched, one per beat for FIXED)
and queues each op under its port, ID and line. A WRAP write, and a WRAP read
whose container is larger than 64 B, is also cut where it wraps back to the
container base. A burst that starts part-way into its container then has two
ops on its first line, queued in that order, and each read op asks for the
32 B beats of its own transfers. R beats are checked against the op whose
bytes they carry. Each op is
merged into the data image on its own, which means that a word loses its
poison only when one op writes all eight of its bytes. A failed fill poisons
every word that no single merged write covered completely. Every trace record of a read
or write is matched to the oldest queued op with that key. The model then
decides which outcomes are legal from its own state and the partition table
version in the record, and checks the outcome, slice, set, way, victim
(valid, dirty, line and partition), exclusive flag and table version.

- A write that commits is merged into the data image at once, so the image
  always holds the latest committed write.
- A read that commits takes a copy of the image line. Every R beat is
  compared with that copy, byte by byte over the lanes it carries.
- A dirty victim takes a copy of the image line when it is evicted, and the
  memory model compares the write-back data, strobes and WUSER with it. A
  write-around is compared with the bytes and strobes of its write.
- An exclusive read that commits sets the reservation of its port and ID in
  an eight-entry table per slice, replacing the oldest when full. A write
  that commits clears every reservation on its line, and an exclusive write
  must succeed exactly when its port, ID and line hold a reservation.
- A fill that memory answers with an error makes its readers expect that
  code. If writes merged into it, the model poisons every word they did not
  fully write.
- A write-back that memory answers with an error leaves its line undefined,
  and later reads of it are not compared.

The trace does not show MSHR retirement or the release of a write-back entry.
The model treats an MSHR as possibly busy for 600 cycles after its install
(or, for a no-allocate fetch, after its last fill beat). A park is accepted
only with a reason the model can see: an older parked op on the line, an open
or possibly open fetch or write-back of the line, every way of the mask
fill-pending, or MSHRs or write-back entries that may all be busy.

Write-back entries, the epoch checks and the scrub flag follow the rules of
the notes instead of fixed windows. A walk step can wait over 100 cycles at
T0, an entry can free well over 64 cycles after its B response, and the data
queue can hold T4 for as long as a port holds RREADY low, so no window would
be safe.

- Commit order. Each stage of the tag pipeline holds one op and ops never
  pass each other. The CAM answer of a commit comes from the lookup in the
  op's last T1 cycle, when the op two records earlier can still be in T3
  and the op three records earlier commits at the latest, so the answer is
  taken between the commit three records earlier and two cycles before its
  own commit. Its table and epoch read (T3 to T4) falls between the commit
  one record earlier and the cycle before its own. An epoch step seen by a record was visible by that
  cycle, and a step it did not see came after the lower end.
- Write-back release. B reaches the slice two cycles after its handshake at
  the memory port, and the entry is valid for at least seven cycles more.
  Every request op on its line other than a forward must therefore park
  until the B handshake is at least 12 cycles before its commit. An entry
  with forwards frees once its forward generations close. Forwards end in
  commit order, and each ends before the last R beat of its read reaches the
  port, so the model bounds the release from those R beats, and until then
  it treats the entry as busy. While a parked miss that needs an entry waits,
  or a flush step has found none, one more entry may be kept.
- WALK_CFG. A walk step carries the setting that stood two cycles before it
  was offered. A step that was on the channel when a change applied may carry
  either setting.

The trace does not name the op that parks, only its port, ID and line. When
an op with that key is already parked and a younger one is queued, a park
record may be either one. The model then takes the younger op, and leaves a
park it cannot attribute for certain out of the check that no op passes an
older parked op.

Invariants
----------

These are checked on every commit or handshake, in every test.

- No line sits in two ways of a set, and no line has two open MSHRs.
- A miss allocates only into a way of its partition's mask in the table
  version the trace records, and that version never goes back.
- The victim is the one the model chooses: the lowest invalid candidate,
  else the masked PLRU walk, among ways that are not fill-pending.
- Every read returns the latest write committed before it, or poison with
  SLVERR.
- No op commits ahead of an older op with the same port, ID and line, and no
  op passes an older parked op on its line.
- B is returned only after every line op of its burst has committed, with
  OKAY or, for a successful exclusive write, EXOKAY.
- Memory never sees a read and a write, or two writes, of one line
  outstanding together, and every memory read or write belongs to a fetch or
  write-back the model expects.
- No request port accepts a transfer before every slice has traced its 1,024
  initialization steps.
- OCCUPANCYn, RD_HITSn and RD_MISSESn equal the model's counts once traffic
  has stopped.
- A walker pass starts 2^12 cycles after the start of the pass before it, or
  right after the last walk commit of that pass is counted if it was late,
  and ``walk_late_o`` pulses exactly for the late passes, 2^12 cycles into
  them. A pass starts when its walk step of set 0 is first offered, because
  that step can then wait well over 100 cycles before it commits.
- A watchdog stops every test at 400,000 cycles, and a progress check fails a
  test that has work open and no handshake or commit for 20,000 cycles.

Tests
-----

Every test starts from random initial state (``+verilator+rand+reset+2``)
with assertions on. ``make test VARIANT=slc8 SEED=11`` runs the list in
``dv/top/tests.txt`` with the unit tests, and CI runs it with seed 11 only.
The random tests (``smoke_random``, ``top_random_mix``, ``top_random_clean``,
``top_one_set``, ``top_reset`` and ``top_commit_stream``) are also run over
further seeds outside CI with ``make seeds VARIANT=slc8 SEEDS="1 2 3"``,
which writes one log per test and seed to ``build/<variant>/seeds``.
Over seeds 1 to 50 these passed 300 of 300 runs in slc8 and 198 of 200 in
slc2. Both slc2 failures were fixed and those seeds pass: ``top_random_mix``
at seed 35 had no dropped failed fill to cover, and ``smoke_random`` at seed
49 showed a fault of the model's re-park matching. After the fix,
``top_random_mix`` passed seeds 1 to 50 in both variants.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Variants
     - What it checks
   * - ``top_smoke``
     - both
     - ID and CONFIG, then full-line, partial, narrow and no-allocate reads
       and writes on every port, counters at the end
   * - ``smoke_basic``
     - both
     - read miss then hit, full-line and narrow partial writes, no-allocate
       writes and reads, WRAP and long INCR bursts, one line read and one
       written by every port together, poisoned writes and a write stream
       into a line whose fill is in flight; each step also checks how often
       memory was read for its line
   * - ``smoke_random``
     - both
     - 300 random INCR, WRAP and FIXED bursts of every size over every
       partition and hint, with 20% RREADY and BREADY gaps and 5% poisoned
       beats, on lines of one set shared by the ports; every written line is
       read back at the end
   * - ``smoke_latency``
     - both
     - the same run as ``top_hit_latency``
   * - ``top_wrap_split``
     - both
     - WRAP bursts within one line give one read op, or two write ops cut
       at the wrap. A full-line write that starts mid-line becomes a partial
       write miss with a fetch, then a merge or hit on the same line. A
       128 B read that starts mid-line gives its first line an upper-beat
       read miss, then a lower-beat merge or hit, both counted
   * - ``top_random_mix``
     - both
     - CPU, GPU and I/O stash traffic on overlapping lines with 25% gaps on
       every channel, memory latency 10 to 120, 2% fill errors, 1%
       write-back errors, poisoned memory words and WUSER poison, partitions
       with disjoint masks and one with an empty mask. Eight reads from
       every port in turn, spread over the run, fetch lines of the pool's
       sets that no other requester touches, and their fills fail, so each
       must be dropped at its install. Eight exclusive pairs on pool lines
       have a plain write of the same port between read and write, so each
       exclusive write must fail
   * - ``top_random_clean``
     - slc8
     - the same traffic without gaps or errors
   * - ``top_one_set``
     - both
     - every port on 24 lines of one set, so misses, victims, write-backs,
       forwards and parks meet
   * - ``top_reset``
     - both
     - reset in mid-traffic, an AR presented in the first cycle after reset,
       registers readable and INIT_DONE clear right after reset, a second
       reset during initialization, then traffic and counters
   * - ``top_reset_first_cycle``
     - both
     - two resets at a random clock edge during misses and writes of every
       port, with memory latency 20 to 120. At the release AR, AW and W of
       one port and an APB access (a read of ID or a write of a PART_CFGn)
       are presented from the first cycle. PREADY must be low while rst_ni
       is low and at the two rising edges of the reset synchronizer, and
       request port ready, RVALID and BVALID low until every slice has
       traced its initialization. ID, the reset value and the written value
       of PART_CFGn are then read, the read returns memory contents because
       its line was dirty in the cache, and the write reads back. The rising
       edges from the release to the first PREADY and the first ARREADY are
       printed
   * - ``top_hit_write_alternate``
     - both
     - 3,000 unloaded read hits and writes in turn with 0 to 20 idle cycles
       between them, on two lines of one set and a line of another set in
       the same data bank. Writes are full-line, sparse-strobe or one-beat,
       and reads and writes come from two ports. Then 300 rounds of two to
       four back-to-back reads of one line, a write and a read accepted in
       the cycle after the write's AW. Every op must hit, and at least one
       read must commit within eight cycles after a write to its line
   * - ``top_paper_fig1``
     - both
     - the reference stream of the paper on a set confined to four ways
   * - ``top_isolation``
     - both
     - partition 1 with mask 16'h000F and a resident working set, alone and
       with aggressors thrashing the same sets in other partitions
   * - ``top_hit_bandwidth``
     - both
     - every port streams 128 B reads over resident lines
   * - ``top_beat_mask_bandwidth``
     - both
     - slc8 streams 64 B bursts that start 32 B into a line, slc2 streams
       32 B bursts
   * - ``top_hit_latency``
     - both
     - single-beat read hits on idle ports, AR handshake to first R beat
   * - ``top_memory_bandwidth``
     - both
     - reads of new lines from every port, memory latency 140 to 160
   * - ``top_excl_race``
     - both
     - exclusive write against a plain write from another port at every
       small offset of issue time
   * - ``top_excl_evict``
     - both
     - reserved line evicted between the exclusive read and write, then a
       plain write between them
   * - ``top_victim_reread``
     - slc8
     - a miss evicts a dirty line and that line is read and written right
       behind it
   * - ``top_fill_write_stream``
     - slc8
     - forty writes to a line while its fetch-and-merge fill is in flight,
       then eight more right after its install
   * - ``top_park_order``
     - slc8
     - every MSHR busy, then a partial write, a full-line write and a FIXED
       write of one line with one ID
   * - ``top_replay_fill``
     - slc8
     - every MSHR busy and the replay queue filled, hits to resident lines of
       the same slice meanwhile
   * - ``top_fill_error``
     - both
     - fills answered SLVERR or DECERR with and without merged partial writes
   * - ``top_wb_error``
     - slc8
     - a dirty victim's write-back answered SLVERR must raise the interrupt
   * - ``top_commit_stream``
     - slc8
     - partition commits every few cycles during a miss stream, VERSION at
       the end
   * - ``top_ord_o1`` to ``top_ord_l2``
     - slc8
     - the four ordering counterexamples, stimulus as the ordering notes give
   * - ``perf_read_bw``
     - both
     - 64 B reads swept over 256 resident lines per port, read-hit bandwidth
       over a 3,000-cycle window, no miss and no memory read
   * - ``perf_read_bw_32b``
     - slc2
     - the same sweep with 32 B reads, each half of a line in turn
   * - ``perf_read_bw_offset``
     - slc8
     - the same sweep with 64 B reads that start 32 B into a line
   * - ``perf_latency``
     - both
     - as ``top_hit_latency`` with 64 B reads
   * - ``top_walk_hit_latency``
     - both
     - whole-line read hits to nine sets of slice 0, each timed from an idle
       walker pass so that its line op reaches T0 0 to 8 cycles after the
       walk step of its set is taken; every offset must be reached, and every
       read must give its first R beat within 16 cycles of its AR handshake
   * - ``top_walk_write_hit_latency``
     - slc8
     - idle partition 1 lines (DECAY 1, EPOCH_LOG2 12) in nine sets and in
       sets 0 to 255 of slice 0, dead after six passes, so that their walk
       steps restamp in every pass; read hits of the nine sets timed 0 to 8
       cycles after the walk step of their set, then one read at a time to
       sets 1000 to 1015 over four passes while the walker restamps sets 0
       to 255 (exactly 256 restamps a pass); every read within 16 cycles
   * - ``top_walk_rewrite_hit_latency``
     - both
     - the same run with a correctable tag error planted in every idle line
       before each pass, so that the walk steps rewrite their sets (in slc2
       the only way they write); the tag CE count must rise by the errors
       planted, the first of them logged and the rest counted lost
   * - ``top_walk_scrub_hit_latency``
     - both
     - all 16 ways of sets 0 to 319 and 1000 to 1014 of slice 0 valid, then
       two phases with WALK_CFG 0x001 and 0x401 so that walk steps scrub;
       in each, reads of nine sets the pass scrubs, one in the scrubbed way
       and one in another way, timed 0 to 8 cycles after the walk step of
       their set, and one read at a time to sets 1000 to 1014 and one line
       of slice 1, each 0 to 8 cycles behind a scrubbing walk step; every
       offset must be reached, scrubs must fall inside the reads, the data
       error counts must not move, and every read must give its first R
       beat within 16 cycles
   * - ``perf_mem_bw``
     - both
     - as ``top_memory_bandwidth`` with 64 B reads, memory latency 150 and
       no limit on open reads; fills in flight stay within the MSHRs and
       memory reads equal the fetching misses
   * - ``perf_isolation``
     - both
     - the same run as ``top_isolation``
   * - ``perf_write_bw``
     - both
     - 256 lines per port are installed dirty by full-line writes, then
       every port writes them again as whole lines with four bursts queued
       ahead of AW; W beats taken at the request ports over a 3,000-cycle
       window. Every write must hit without parking and nothing may reach
       memory. The mean and longest time from AW to B are printed. No
       target
   * - ``perf_writeback_bw``
     - both
     - four sets per port in every slice are filled with dirty lines, then
       every port writes new lines into them as whole lines, so every write
       misses and evicts a dirty line, with B after 8 cycles. Each memory
       port must take one W beat per cycle over a 4,000-cycle window, less
       the beats of one line. Every write must be a full-line miss with
       exactly one write-back, and memory must see no read
   * - ``perf_forward_bw``
     - both
     - sixteen dirty lines of one set per slice are evicted while memory
       holds every B response, so all sixteen write-back entries of every
       slice hold a sent line. The victims are then read by port 0 over
       every slice, by every port over every slice, and by port 0 from
       slice 0 alone, 2,000 cycles each, with at most three reads open per
       slice. Every read must be forwarded and none may park. No target
   * - ``perf_fill_bw``
     - both
     - 64 B reads of new lines with a fixed memory latency of 10 cycles,
       from port 0 alone and then from every port, over 3,000 cycles each.
       Every read must miss, and memory reads must equal the fetching
       misses. The parked reads are printed. No target
   * - ``top_paper_decay``
     - slc8
     - the decay example of Section 2.4 (Figure 5) on one set confined to
       four ways, A B C D resident, B and D of a decaying partition, epoch
       waits where the figure lets a line decay; the same stream with decay
       off
   * - ``top_decay_victim_order``
     - slc8
     - dead lines of any owner go before PLRU inside the mask, lowest way
       first; a line of a partition without decay and a line read within the
       last epoch are never dead; a commit that turns decay off revives the
       partition's lines
   * - ``top_walker_starved``
     - slc8
     - single-beat hits from every port into one slice for nine epochs at
       2^12 with misses of a decaying partition whose sets are filled
       first, so that the misses evict: every victim checked,
       WALK_STATUS.LATE stays 0, read-hit bandwidth printed
   * - ``top_epoch_hold``
     - slc8
     - a CLEAN flush with every B response held starves one slice's walker;
       the epoch steps at most once, LATE and IRQ_STATUS.WALK_LATE are set,
       epochs resume after the release
   * - ``top_walker_slots``
     - slc8
     - misses at memory rate with an idle decaying partition: no late pass,
       restamps happen, bandwidth and walk steps per slice printed
   * - ``top_scrub``
     - both
     - single-bit data and tag errors planted through the RAM back door are
       corrected in place by the scrub, a double-bit error is counted once
       and reads as poisoned, a write right behind a corrected read is kept
   * - ``top_decay_isolation``
     - slc8
     - isolation with both aggressor partitions decaying
   * - ``top_flush_shrink_inflight``
     - both
     - mask shrink and flush by partition while the partition's fills are in
       flight; afterwards no line of the partition, occupancy 0, memory
       holds every acknowledged write
   * - ``top_flush_r1_victim``, ``top_flush_r1_around``
     - both
     - the flush stays busy while a victim write-back or a write-around
       waits for its held B response
   * - ``top_flush_wb_pending_read``
     - both
     - a read of a line whose write-back is pending, with and without a
       flush running
   * - ``top_flush_range``
     - both
     - each operation on ranges that start and end inside a slice's sets, a
       range past the top of the address space, and size 0
   * - ``top_flush_way``
     - both
     - each operation after ways 4 to 7 are handed to another partition;
       other ways untouched
   * - ``top_flush_refused``
     - both
     - a command while busy, operation 0 and selector 3 are refused, the
       running flush completes unchanged, DONE and REFUSED behave as
       specified
   * - ``top_err_log``
     - both
     - tag CE and UE, data CE and UE, fill SLVERR and DECERR and write-back
       SLVERR each reach their counter and interrupt bit; the log keeps the
       first error and counts the rest; W1C clears; STATUS.INEXACT
   * - ``top_flush_walker``
     - slc8
     - CLEAN_INV by partition of 480 dirty lines in one slice with memory B
       after 1,400 to 1,600 cycles, so the flush outlasts eight epochs of
       2^12, while partition 1 decays at 2^12 with misses and hits in that
       slice and in another: no late pass in any slice, WALK_STATUS.LATE and
       IRQ_STATUS.WALK_LATE clear, partition 1 keeps stepping, misses take
       dead lines, every victim checked, memory holds every flushed line
   * - ``top_ue_dirty_victim``
     - both
     - a double-bit error planted in one word of a dirty line that a miss
       evicts, and in another dirty line that a CLEAN range flush writes
       back: memory sees WUSER poison on that word only and the image data
       on the others, each is logged as a data UE with its set, way 0 and
       line, ERR_COUNT3 and IRQ_STATUS.DATA_UE follow, and both lines read
       back from memory give SLVERR with RUSER
   * - ``top_flush_clean_inv_misses``
     - both
     - CLEAN_INV by partition of 256 dirty lines in ways 0 to 7 of 32 sets of
       one slice, while misses of another partition (three in four full-line
       writes) into ways 8 to 15 of the same sets, all dirty, arrive in a
       quarter of the cycles, with memory B after 600 to 800 cycles. All 16
       write-back entries must be busy at once, and the flush must be done
       within 100,000 cycles of its start. Then every way is cleaned, every
       write-back must have reached memory with its B response, and memory
       must hold every line
   * - ``top_flush_release_share``
     - both
     - one slice with three partitions on ways 0 to 3, 4 to 7 and 8 to 15, all
       full of dirty lines. With B responses held, 16 misses of the second
       take every write-back entry and 12 more park, then CLEAN_INV of the
       first starts and may remove nothing. Every port then streams 512 B
       stash writes that hit the third partition's lines in every slice, and
       memory answers B after 300 to 500 cycles. The flush must be done
       within 60,000 cycles, its first write-back must commit before the
       last parked miss, and memory must hold every line after a clean of
       every way
   * - ``top_walker_pass_spacing``
     - both
     - misses from every port into one slice at memory latency 60 to 80,
       12 bursts open per port in slc8 and 20 in slc2, a quarter of them
       partial writes, with a scrub on every walk step, for 16 passes. The
       walk step of set 0 must commit more than 64 cycles after its offer at
       least once, the model checks every pass start, and WALK_STATUS.LATE
       and IRQ_STATUS.WALK_LATE must match the model's late passes

The reference stream test replays the example of Section 2.2 (Figure 1) of
"A Comparison of Capacity Management Schemes for Shared CMP Caches". Lines A,
C, E and F of partition 1 are loaded into one set whose partitions both have
mask 16'h000F, then the stream B A B C B E B F B A is read, B from partition 2.
The outcome of every reference comes from the model (the paper's LRU column
M M H M H M H M H M is printed for comparison only, because the block uses
tree PLRU).

The isolation test passes only if partition 1 counts the same number of hits
with and without the aggressors, every one of its reads hits, RD_HITS1 moves
by the same amount, none of its lines is evicted after warm-up and
OCCUPANCY1 equals its working set at the end. The aggressors must evict at
least 100 of their own lines, so that the sets are known to be thrashed.

Stress tests
------------

The stress tests push each queue and table of a slice to its limit and past
it, so that a slice which moves these structures into RAM can be compared with
the one that holds them in flops. Behaviour, throughput and latency must not
change, so every test runs unchanged on both and the model checks every
outcome and every beat as usual. The limits they aim at are those of the
tag pipeline and MSHR notes: 24 MSHRs of four targets, 16 write-back entries
and 16 replay entries per slice, eight reservations per slice with the oldest
replaced.

The model keeps, per slice, the number of parked ops and the peaks of open
fetches, busy write-back entries and parked ops, and the largest target list.
A test fails when its stimulus did not reach the limit it is about.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Variants
     - What it checks
   * - ``top_stress_mshr``
     - both
     - misses from every port to one slice with the fills held: all 24 MSHRs
       busy, three lines with four targets and two further reads parked on
       the full list, write merges followed by a read and a parked write,
       primaries with no MSHR left; read hits to the same slice must finish
       within 200 cycles while ops stay parked; then more misses than MSHRs
       and replay entries together, slow memory (300 to 500 cycles) with 30%
       ready and 20% valid gaps, and every line read back
   * - ``top_stress_replay``
     - both
     - eight misses to one set park behind 24 held fills, with a write, a
       read and a full-line write parked behind two of them. Memory then
       lets one fill through every 200 cycles, and the eight must commit in
       the order they parked. Twelve more misses of a set then park behind
       24 held fills, which memory lets through in rounds 400 cycles apart
       (three back to back, two started one cycle apart, two started four
       cycles apart, six back to back). In every round the parked misses
       must replay first in the order they parked, and no miss may take an
       MSHR while an older parked miss waits. Then 24 held fills
       and 40 more misses: exactly 16 ops are parked at once and a read hit
       to the slice does not commit while they are
   * - ``top_stress_resp``
     - both
     - every port reads hits, fills, target list responses and write-back
       forwards on IDs 0 to 7 with RREADY and BREADY stalled in runs of up to
       80 cycles, B responses from memory held in waves; every port must see
       all four sources
   * - ``top_stress_wb``
     - both
     - dirty victims from full-line writes to eight sets confined to two
       ways, with 40% memory ready gaps and B after 200 to 400 cycles: all 16
       write-back entries busy, reads of the victims forwarded or parked, then
       a CLEAN flush of the partition and every line compared with memory
   * - ``top_stress_wdata``
     - both
     - every port writes full lines, mid-line WRAP lines, 8 B words, sparse
       lines and 32 B runs into 16 lines of four sets confined to two ways,
       with WVALID stalled in runs of up to 16 cycles. A quarter of the
       writes have a second 8 B write of the line from another port right
       behind, and half have a read of the line from the next port. Every
       line is read back
   * - ``top_stress_errq``
     - both
     - one data CE logged first, then in two or three slices at once three
       data CEs, a data UE, a tag CE, two failed fills and a failed
       write-back timed to report within a few cycles of each other. The
       first error stays logged, LOST counts the burst, every ERR_COUNT and
       IRQ_STATUS bit matches. The burst is repeated into a cleared log,
       which must hold one of its errors with LOST one less
   * - ``top_stress_excl``
     - both
     - twelve reservations in one slice leave the eight youngest, a repeated
       read makes its entry the youngest, a second line replaces the first
       of one port and ID, then exclusive pairs from every port on four lines
       with plain writes between
   * - ``top_stress_mix``
     - both
     - CPU, GPU and I/O stash traffic with 25% gaps on every channel, stall
       runs, memory latency 10 to 400, 1% fill and write-back errors, poison,
       held B waves and partition 1 switching between 2 and 4 ways; a CLEAN
       flush of every way at the end and every CPU line compared with memory.
       The first port sends 1,000 bursts in slc8 and 1,500 in slc2. Every
       200 to 400 cycles the ports in turn read a line that no other
       requester touches and memory fails its fill, so the test drops failed
       fills (``OUT_INSTALL_DROP``) whatever the timing of the other fills.
       At seed 11 it dropped 12 in slc8 and 17 in slc2 (``make test
       VARIANT=slc8 TESTS=top_stress_mix``, and the same for slc2), and in
       slc8 12, 16 and 14 at seeds 1 to 3 (the same bench run with
       ``+seed=1`` to ``3``)
   * - ``top_stress_long_waits``
     - both
     - every port reads resident lines of slice 0, writes full lines into
       sets confined to two ways and reads and writes the dirty victims right
       behind, with up to 32 bursts open, RREADY stalled in runs of up to 400
       cycles, B after 4 to 16 cycles and WALK_CFG.SCRUB_EN toggled every 20
       to 80 cycles. Two directed phases follow. Every way of sets 240 to
       303 of slice 0 is filled, and once the walker of the idle slice has
       passed set 236, every port floods the slice with one-beat read hits
       over those sets for 900 cycles, with SCRUB_EN set 100 cycles in, so
       the walk step that is not urgent waits until its schedule catches up.
       Then 48 rounds each hold the fills of 16 (later 14) no-allocate
       fetches of port 0 with two targets each and the B responses of eight
       evicted dirty lines, let the fills go, and 16 to 62 cycles later send
       eight hit reads of port 0 to slice 0 and a write to each held line,
       while port 0 keeps 8 (later 12) reads of other slices open. The B
       responses go once the hit reads stop committing. It fails unless a walk step waited more than 100 cycles
       at T0, an op stayed more than 64 cycles from its T3 read to its
       commit, an op parked on a write-back entry more than 64 cycles after
       its B, and a walk step offered across a WALK_CFG change committed more
       than 64 cycles after the write, and it prints each longest wait
   * - ``top_error_flood``
     - both
     - 64 sets of the last slice each hold a dirty line with uncorrectable
       words in both beats and one bad tag entry (a CE on that line, or in
       four sets a UE on a clean line), and four sets also a line with one
       correctable word. Memory holds 16 fills that will fail and 8
       write-backs that will fail, all of the same slice. One read of each
       set, spread over the ports, then gives a tag event and two data
       events per op, every port then reads every line twice, and memory
       answers while the first reads are under way. Some events must be
       dropped.
       Every read must return SLVERR with RUSER poison on every beat of an
       uncorrectable line and OKAY with the corrected data otherwise, and a
       failed fill its memory response. The model expects one data event
       per bad beat of every hit read that commits before the rewrite of
       its line. ERR_LOG_LOST must count every event that was not logged,
       each ERR_COUNT may fall short of its events only by the dropped ones,
       IRQ_STATUS and ``irq_o`` must follow the counters and STATUS.INEXACT
       must be set. The first flood goes into an empty log, which must hold
       one of its errors. The second follows a logged data UE, which must
       stay in the log

The replay order is checked from the commit records. The model logs every
commit of an op that had parked before, and the test compares the first
replay of each parked miss in a release round with the order in which they
parked. Every release wakes every op that waits for an MSHR, and no group op
is in the pipeline when a round starts, so the oldest woken op must replay
first (Tag pipeline, Replay queue). The MSHR rule is checked on every
``OUT_RD_MISS`` of a replayed miss. Memory cannot release two MSHRs of one
slice in exactly one cycle, because fills of one slice share a memory port,
so the closest releases are back-to-back fills. In ``top_stress_errq`` the ERR_COUNT values are
exact only while no slice drops an event, which the data notes rule out for
bursts of this size, and LOST is exact either way.

The RAM models drive X wherever a read has no valid word (Synthesis, Read
contract), so every test also checks that no reader uses a stale RAM output.
At seed 11 all eight stress tests pass in both variants.

Read queue tests
----------------

Each request port reaches the slice arbiters through a read queue of four
entries, which offers its oldest entry and, when that one addresses another
slice, the entry behind it (Crossbar and memory ports, Request channels). A
read can therefore reach its slice ahead of an older read of the same port,
and the port must still return R in AR order per ID. The tests make one slice
slow, either with misses at long memory latency or held fills, or with hit
reads from the other ports that keep it busy, and send reads of another slice
between the slow ones.

Besides the model's checks, these tests check the following:

- Every read returns all its beats once, and the reads of one port and ID
  return one burst after the other in AR order.
- Reads of one port to one line commit in AR order. When a write of another
  port lands between them, no read returns the old line after an older read
  returned the written one.
- A read that races a write of its own port to the same line returns the
  whole line either as it was before the write or after it, and every read
  after B returns the written bytes where the write had strobes and the old
  bytes elsewhere.

The old and the written line are worked out by the test from the data image
and the write's strobes. Each test fails when its stimulus did not reach the
case it is about, as noted in the table.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Variants
     - What it checks
   * - ``top_read_queue_id_order``
     - both
     - port 0 reads on one ID alternate between misses of the last slice at
       memory latency 200 to 400 and hits of slice 0, and the last port does
       the same with 32 B reads of the upper half. Then port 0 alternates
       hits of the last slice, which the other ports keep busy with hit
       reads, and hits of slice 0, and then spreads 96 reads over four IDs
       and all three kinds. A younger read of one ID must have its data
       first at least once, and a read must finish ahead of an older read
       of another ID at least once
   * - ``top_read_queue_same_slice``
     - both
     - 16 rounds in which port 0 reads one resident line of slice 1 on IDs
       1, 2, 1 and 3, each followed by a read of the next slice on ID 9, the
       last two pairs 12 cycles after the first two, while the other ports
       keep slice 1 busy and the last port writes the line with sparse
       strobes. The write is sent from 22 cycles before the first read to 9
       cycles after it, 2 cycles later in each round. Then four rounds with
       the pairs back to back are sent while slice 1 takes no request,
       because its 24 MSHRs wait for held fills and 16 replay entries are
       parked, and after port 0 has used its read credits into the slice.
       No read of slice 1 may finish before the fills are released, and a
       read of the next slice must pass the blocked head. The write must
       land between two reads of a line in at least one round
   * - ``top_read_queue_full``
     - both
     - every port sends 44 line reads that miss in one slice (2 in slc8, 0
       in slc2), with the fills held. Each port has fewer reads open than return slots, so only the
       read queue can hold ARREADY low, and every port must see it low
       against a waiting AR for 200 cycles. After the release every line is
       read from memory once and every op commits once. Then 48 reads per
       port at memory latency 400 to 600, a third of them hits of the next slice,
       with 30% RREADY gaps, where every port must see ARREADY low and a hit
       must pass an older miss of another ID
   * - ``top_read_queue_rw_line``
     - both
     - 40 rounds in which port 0 sends up to six hit reads of slice 1, then
       a read of a resident line (64 B, 32 B or 8 B) and a sparse full-line
       write of that line a few cycles apart, while the other ports keep
       the slice busy. Then port 0 and the last port read the line after B.
       At least one racing read must return the old line. Then two reads of
       two of the lines wait in port 0's queue behind two reads of the next
       slice, which takes no request while its fills are held, and the
       writes of both lines are sent and answered. Neither read may finish
       before the release, and both must then return the written line
   * - ``top_read_queue_reset``
     - both
     - as the held phase of ``top_read_queue_full``, until every port has
       seen ARREADY low for 100 cycles, then a reset. Every read open at the
       reset must be aborted, and after initialization every port reads the
       same lines on the same IDs between lines of another slice. Nothing
       queued before the reset may reach a slice after it, which the model
       sees as a commit of an op that was never issued
   * - ``top_read_queue_random``
     - both
     - 600 bursts per port (``+count``) over 3,072 lines: INCR reads of 65 to 320 B from
       an unaligned start, WRAP reads of 4 to 16 bus beats, line and narrow
       reads on four IDs, and one burst in ten a short write. For spells of
       300 to 1,500 cycles, 60% of the bursts of every port go to one slice.
       Gaps of 30% on AR, AW and W, RREADY gaps of 20% with stall runs of up
       to 40 cycles, memory latency 20 to 300 with 10% gaps. At least one
       read must span two slices

The tests were run at seed 11 with
``make test VARIANT=slc8 TESTS='@(top_read_queue*)'`` and the same for
slc2. The directed tests were also run over seeds 1 to 5 and
``top_read_queue_random`` over seeds 1 to 5 in both variants, by starting
the built testbench with the runner's plusargs. In slc8 the random test
also passed seeds 6 to 30 and one run of 3,000 bursts per port at seed 77,
on a build before ``top_read_queue_reset`` and the held reads of
``top_read_queue_rw_line`` were added. No run found a fault in the design.

.. list-table::
   :header-rows: 1

   * - Test
     - slc8, seed 11
     - slc2, seed 11
     - seeds 1 to 5
   * - ``top_read_queue_id_order``
     - pass
     - pass
     - pass in both
   * - ``top_read_queue_same_slice``
     - pass
     - pass
     - pass in both
   * - ``top_read_queue_full``
     - pass
     - pass
     - pass in both
   * - ``top_read_queue_rw_line``
     - pass
     - pass
     - pass in both
   * - ``top_read_queue_reset``
     - pass
     - pass
     - pass in slc8
   * - ``top_read_queue_random``
     - pass
     - pass
     - pass in both

The first slc2 run of ``top_read_queue_reset`` failed because the test
cleared the model in the cycle the reset was asserted, while walk records of
that cycle still reached it. It now clears the model four cycles into the
reset, as ``top_reset`` does. That version passed at seed 11 in both
variants and over seeds 1 to 5 in slc8 only.

In the held phase of ``top_read_queue_full`` every port had ARREADY low
against a waiting AR for 200 cycles in every run. In the blocked rounds of
``top_read_queue_same_slice`` exactly one read of the next slice passed the
blocked head in every run, which is what the queue allows, because only the
entry right behind the head can pass it. Of the 40 racing reads of
``top_read_queue_rw_line``, 1 to 7 returned the old line in slc8 and 35 to
38 in slc2.

Once the slice and the tag pipeline took requests through landing registers,
a write sent with the reads of a busy round of
``top_read_queue_same_slice`` reached T0 behind all four of them, and no
round had the write between two reads. The write is now swept from ahead of
the reads to behind them, and the second pair of reads goes later. In slc2 the
write landed between two reads of the line in 7 rounds at seed 11
(``make test VARIANT=slc2 TESTS=top_read_queue_same_slice``) and in 7 or 8
over seeds 1 to 10 (``make seeds VARIANT=slc2 SEEDS='1 2 3 4 5 6 7 8 9 10'
TESTS=top_read_queue_same_slice``), and every run passed. The slc8 runs of
the new stimulus are not recorded here yet.

Flush release and walker tests
------------------------------

A flush step that finds no free write-back entry waits off the maintenance
channel until a released entry is kept for it, and releases go in turns to
the waiting step and to the oldest parked miss that needs an entry
(Maintenance, Waiting for a write-back entry). The two flush tests make every
write-back entry of a slice busy with slow B responses while misses that
need entries compete with the flush. They fail when the flush does not finish
within its bound or a parked miss never commits, when a write-back never
reaches memory, or when memory does not hold every line at the end.
``top_flush_release_share`` also needs the flush's first write-back to commit
before the last parked miss. Each prints figures without a target:

- ``flush_clean_inv_misses_cycles``, from the flush command to FLUSH_STATUS
  showing it done;
- ``flush_clean_inv_misses_miss_wait``, the longest miss of the stream from
  submission to its response;
- ``flush_release_share_cycles``, from the release of the B responses to the
  flush done;
- ``flush_release_share_stash_write``, the longest 512 B stash write.

Model rules
-----------

We ran ``make test VARIANT=slc8 TESTS='@(top_stress_long_waits|top_smoke|top_one_set|top_random_mix|top_scrub|top_stress_wb|top_stress_resp|top_walker_pass_spacing|top_flush_walker|top_reset|top_flush_clean_inv_misses|top_flush_release_share)'``
and the same list without ``top_stress_resp``, ``top_flush_walker`` and
``top_flush_clean_inv_misses`` for slc2, at seed 11, with the rules above in
place of the windows. The model reported no error in any of them.
The figures below are from ``make test VARIANT=slc8
TESTS=top_stress_long_waits`` and the same for slc2, at seed 11, with the
directed phases of the test (Stress tests). The model reported no error in
either run. slc8 reaches every case. slc2 reaches the two walker cases, but
not a T4 hold or a late park, so the test still fails there:

.. list-table::
   :header-rows: 1

   * - Longest, seed 11
     - slc8
     - slc2
     - needed
   * - walk step wait at T0
     - 683 cycles
     - 683 cycles
     - over 100
   * - T3 read to commit
     - 94 cycles
     - 17 cycles
     - over 64
   * - park on a write-back entry after its B
     - 95 cycles
     - 14 cycles
     - over 64
   * - walk step across a WALK_CFG change, write to commit
     - 590 cycles
     - 590 cycles
     - over 64
   * - release the rule allowed after B
     - 138 cycles
     - 82 cycles
     - none
   * - first op on a released line after B
     - 12 cycles
     - 14 cycles
     - at least 12

The walk cases come from the hit flood. The walker of an idle slice runs
ahead of its schedule, and a step that is not urgent takes only a slot that
no new request wants, so under the flood it waits until the schedule makes
it urgent (Maintenance, Walker).

The request ports keep a return slot for every read they accept, so RREADY
held low never backs up into the slice's data queue. T4 is held instead
through the response credits of one port. Each port queue of a slice keeps a
spare entry for MSHR and forwarded beats, and a beat that leaves the queue
refills that spare before it returns a credit to the data unit (Data array
and slice assembly, Response queues and acks). While target beats of port 0
keep taking the spare, a hit read of port 0 at the head of the data op queue
gets no credit, and the ops queued behind it hold T4. In slc8 this happened
in some of the 48 hold rounds only, and the figures moved with the delay
between the fill release and the hit reads by a few cycles. In slc2 no round
held a hit read, and we did not find out why before this run. A sweep of the
delay from 16 to 146 cycles (``+hold_delay=16``, ``60``, ``100``, ``140``)
left the longest stay in T4 at 17 cycles.

We also started the built testbench with the runner's plusargs at seeds 1
to 3. slc8 passed every seed, with T4 stays of 94 cycles and parks 92 to 96
cycles after B. slc2 failed the same two checks at every seed, with T4
stays of 17 to 20 cycles and parks 15 to 19 cycles after B. With the new
lower end of the CAM answer, ``top_smoke``, ``top_random_mix`` and
``top_stress_wb`` passed at seed 11 in both variants, and ``top_one_set``,
``top_stress_resp`` and ``top_flush_release_share`` in slc8. The other tests
of the list above have not been run again since that change.

The first slc2 run of the hold rounds showed a false error of the model. A
write that looked up its line's write-back entry before the B response sat
in T1 to T3 behind the held T4 and parked 28 cycles after the B, which the
model called a park without a reason. The model took the CAM answer from no
earlier than the commit two records before, which came after the entry's
release. The tag pipeline compares the line in T1 and uses that answer from
T2 on (Tag pipeline, Hazards and holds), so in the lookup cycle the op two
records ahead can still be in T3. The model now takes the commit three
records before as the lower end (Commit order, above).

``dv/top/model_faults.sh`` applies the deliberate test bugs of
``dv/top/model_faults.tsv`` to copies of the design. Its one row makes
``slc_wb`` release an entry five cycles early, from the first stage of its B
delay instead of the last. ``top_stress_long_waits`` caught it in slc8 at
seed 11 (``bash dv/top/model_faults.sh slc8 11``), after the change of the
CAM lower end: a read miss committed 8 cycles after the B handshake of its
line's write-back.

``top_walker_pass_spacing`` is about the pass timer. The walk step of set 0
can wait at T0 for over 100 cycles, because installs go first and a held T4
holds T0 too, so its commit is no measure of the pass start. In its stimulus
at seed 2 in slc8 the step waited up to 117 cycles at T0, offered urgent, with
``data_ready_i`` low in 98 of them and an install offered in 108. The commits
of set 0 came 3,976 to 4,204 cycles apart, while every pass started exactly
4,096 cycles after the one before. The model therefore takes the pass start
from the offer on the maintenance channel.

We ran ``make test VARIANT=slc8 TESTS='@(top_flush*|top_walker*)'`` and the
same for slc2 at seed 11 on the design with the flush wait, and ran the
built testbench with the runner's plusargs on seeds 1 to 5.

.. list-table::
   :header-rows: 1

   * - Test
     - slc8, seed 11
     - slc2, seed 11
     - seeds 1 to 5
   * - ``top_flush_clean_inv_misses``
     - pass
     - pass
     - pass in both
   * - ``top_flush_release_share``
     - pass
     - pass
     - pass in both
   * - ``top_walker_pass_spacing``
     - pass
     - pass
     - see below
   * - ``top_flush_walker``
     - pass
     - slc8 only
     - pass

The figures below come from the CI run of the current RTL (commit 7154df5).

.. list-table::
   :header-rows: 1

   * - Figure, seed 11
     - slc8
     - slc2
   * - ``flush_clean_inv_misses_cycles``
     - 25,973 cycles
     - 25,156 cycles
   * - ``flush_clean_inv_misses_miss_wait``
     - 4,139 cycles
     - 2,126 cycles
   * - ``flush_release_share_cycles``
     - 4,275 cycles
     - 4,427 cycles
   * - ``flush_release_share_stash_write``
     - 733 cycles
     - 1,020 cycles
   * - ``flush_walker_flushed_slice_read_wait``
     - 397 cycles
     - slc8 only
   * - ``walker_pass_spacing_set0_commit_lag``
     - 142 cycles
     - 61 cycles (16 bursts open per port)

``top_walker_pass_spacing`` was run again once its stimulus had grown to 16
passes with 12 bursts open per port in slc8, with ``make test VARIANT=slc8
SEED=11 TESTS='@(top_walker_pass_spacing)'`` and with the built testbench and
the runner's plusargs on seeds 1 to 8. Every run passed. Its reach is the
longest lag from the offer of the walk step of set 0 to its commit
(``walker_pass_spacing_set0_commit_lag``), which must exceed 64 cycles. A run
took 35 to 71 s on a shared machine.

.. list-table::
   :header-rows: 1

   * - Seed
     - slc8 reach
   * - 1
     - 146 cycles
   * - 2
     - 132 cycles
   * - 3
     - 117 cycles
   * - 4
     - 73 cycles
   * - 5
     - 113 cycles
   * - 6
     - 118 cycles
   * - 7
     - 110 cycles
   * - 8
     - 138 cycles
   * - 11
     - 137 cycles

Seed 4 clears the reach check by only 9 cycles. Those slc8 runs were made
before the fixes for the unit layouts. On the current RTL the CI run gave
142 cycles in slc8 at seed 11, and 61 cycles in slc2 with 16 bursts open
per port, which failed the check. With 20 bursts open per port, now the slc2
default, the built slc2 testbench reached 73, 96, 103, 116 and 122 cycles at
seeds 1 to 5 and 125 at seed 11, and every run passed.

Before the flush wait, a step that found no entry visited its set again at
once and kept the maintenance slot, which goes ahead of new requests. At
seed 11 in slc8 the flush under misses then took 13,319 cycles, during which
only 41 misses committed and one waited 13,464 cycles, the stash writes
waited up to 4,180 cycles, and the read wait of ``top_flush_walker`` was
4,067 cycles. With the wait, 351 misses commit during the flush.

No top-level stimulus has made a pass late, so the rules for a late pass are
checked only by ``slice_maint_walk``. On the design before the flush wait,
holding RREADY low on every port for 6,144 cycles behind 96 hits of one slice
did not make one late either (the longest pass took 3,938 cycles).

Read hit, RREADY and flush window tests
---------------------------------------

These tests sit at the edges of three rules: the same-set hold at T0 with
the data unit's hazard checks behind it, the port's return buffer, and the
flush status in the registers.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Test
     - Variants
     - What it checks
   * - ``top_hit_adjacent``
     - both
     - a read miss to a fresh line at memory latency 30, then a second read
       of the line from another port, swept over 31 issue times around the
       install, in four rounds of which two have hit reads of the same slice
       running on the last port. Then 33 rounds per slice of a write to one
       32 B beat of a dirty line (the beat, sparse strobes in it, or the
       whole line) and a read of that beat (the beat, a WRAP line read with
       it critical, or 8 B inside it) from another port, 4 cycles before to
       28 cycles after the write. The model checks every beat. A read hit
       must commit exactly 5 cycles after the install of its line, and 5
       cycles after a write hit of its line, at least once each, by the
       commit monitor's stamps, and no two commits on one set may be closer
       than 5 cycles
   * - ``top_rready_stall``
     - both
     - ports 1 and up stream 64 B read hits over 256 resident lines each
       while port 0 is idle, then while port 0 holds RREADY low with 96 reads
       sent (hits of one and two beats, 8 B reads, 256 B reads over four
       lines and no-allocate misses, in every slice), then while port 0
       raises RREADY one cycle in 8 with 16 reads kept queued. Port 0 must
       take no beat while RREADY is low, and after the release every read of
       port 0 must complete within 20,000 cycles with all its beats and the
       model's data. The other ports' read-hit bandwidth of each phase is
       printed (``rready_stall_others_read_hit_bw_alone``, ``_held``,
       ``_slow``, no target)
   * - ``top_flush_idle_window``
     - both
     - partition 5 (ways 0 to 7) holds four lines in each of four sets of
       every slice, half of them dirty, beside dirty lines of partition 6.
       Twelve flushes by partition follow, each written with FLUSH_SEL.WAYS
       at 16'hFFFF. After the FLUSH_CMD write the next access is
       ``slc_wait_idle``, or twelve back-to-back reads of FLUSH_STATUS and
       STATUS from the next cycle or one later, which must show BUSY set and
       DONE clear, or a second command (a way INV or the same flush) 0 to 6
       cycles after the first, which must be refused, or, in one round, the
       flush is written in the cycle after a CLEAN's BUSY was read clear.
       When ``slc_wait_idle`` returns, the model must hold no line of the
       partition, OCCUPANCY5 must read 0, DONE must be set and REFUSED set
       exactly when a second command was written, every line of partition 6
       must still be held, and a read of every line of the partition must
       miss, moving RD_MISSES5 by the line count and RD_HITS5 not at all

A read that issues in the first cycle the same-set hold allows commits 5
cycles after the op ahead of it on the set (Tag pipeline, Hazards and
holds), so that is the closest a read hit can follow an install or a write
hit of its line. The written line is dirty before the sweep, because the
first write to a clean line writes the set and delays the next issue by a
cycle. The test prints how many reads landed at each distance.

The RREADY of port 0 is forced on the requester's own signal, so the
requester and the design see the same handshakes.

We ran ``make test VARIANT=slc8 TESTS='@(top_hit_adjacent|top_rready_stall|top_flush_idle_window)'``
and the same for slc2 at seed 11 on the current RTL. All three pass in both
variants.

.. list-table::
   :header-rows: 1

   * - Result, seed 11
     - slc8
     - slc2
   * - reads 5 cycles after an install of their line
     - 24
     - 24
   * - reads 5 cycles after a write hit of their line
     - 22
     - 26
   * - other ports' read-hit bandwidth, port 0 idle, held, slow
     - 95.9, 96.0, 96.0 B/cycle
     - 16.0, 16.0, 16.0 B/cycle
   * - ``top_flush_idle_window``
     - pass
     - pass

The other ports run at the full rate of their buses (three 32 B ports in
slc8, one 16 B port in slc2) in every phase, so a port that stops taking R
holds up no other port.

Cover points
------------

Each directed test fails if its stimulus did not produce the outcome it is
about. ``top_random_mix`` must reach ``OUT_RD_MERGE``, ``OUT_WR_MERGE``,
``OUT_PARK``, ``OUT_WR_AROUND``, ``OUT_RD_MISS_NOALLOC``,
``OUT_WR_MISS_FULL``, ``OUT_EXCL_FAIL`` and ``OUT_INSTALL_DROP``, and
``top_one_set`` must reach ``OUT_PARK``, ``OUT_RD_FORWARD`` and
``OUT_RD_MERGE``.

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 10 45 45

   * - Case
     - Top-level test
     - Notes
   * - P1
     - all slc2 tests
     - ``top_random_mix`` includes lines whose tags use every bit up to PA[39]
   * - P2
     - ``top_excl_race``, ``top_excl_evict``
     -
   * - O1
     - ``top_victim_reread``, ``top_ord_o1``, ``top_one_set``
     - memory ordering checked by the memory model
   * - O2
     - ``top_fill_write_stream``, ``top_ord_o2``
     -
   * - O3
     - ``top_park_order``, ``top_ord_o3``
     -
   * - L2
     - ``top_replay_fill``, ``top_ord_l2``
     - the overflow assertion itself is in the tag pipeline
   * - L3
     - ``top_fill_error``, ``top_random_mix``
     -
   * - L7
     - ``top_wb_error``
     - fails until the error log and interrupt are built
   * - L8
     - ``top_commit_stream``
     -
   * - B1
     - ``top_hit_bandwidth``
     -
   * - B2
     - ``top_beat_mask_bandwidth``
     -
   * - B3
     - ``top_memory_bandwidth``
     - prints the fills in flight per memory port
   * - B5
     - ``top_hit_latency``
     -
   * - R1
     - ``top_flush_r1_victim``, ``top_flush_r1_around``
     - flush completion while a victim write-back is still pending: a
       CLEAN_INV flush by partition starts while a dirty line of that
       partition, just evicted by a miss, waits for its B response, which the
       memory model holds; ``slc_wait_idle`` must not return before that B
   * - R2
     - none at top level
     - poison plus any single further bit flip must still decode as poison;
       this is a unit test of the data code

L1, L4, L5, L6 and B4 need error injection inside the arrays or the walker,
which the top level cannot reach through its ports. They are left to the unit
tests and to the decay work.

Corner cases
------------

The requirements name five corner cases. Each has a directed top-level test
that fails when its stimulus did not reach the case, and the model checks
every commit of the run as in any other test.

.. list-table::
   :header-rows: 1
   :widths: 30 22 48

   * - Corner case
     - Test
     - What it checks
   * - Mask shrink and flush by partition while that partition's fills are
       in flight
     - ``top_flush_shrink_inflight``
     - fills of partition 1 held 300 to 400 cycles in memory when its mask
       goes from 16'h00FF to 16'h000F and CLEAN_INV by partition starts:
       marked fills install and are flushed, no line of the partition is
       left, OCCUPANCY1 is 0, memory holds every acknowledged write, later
       misses stay in the new mask
   * - Walker starved by full-bandwidth traffic near stamp aliasing
     - ``top_walker_starved``, ``top_flush_walker``, ``top_epoch_hold``
     - hits from every port into one slice for nine epochs of 2^12 with
       evicting misses of a decaying partition, and a flush that outlasts
       eight epochs with write responses slowed: no late pass and every
       victim, dead or PLRU, as the model chooses. With every B response
       held, a pass does run late and the partition steps at most once
       before the next pass starts
   * - Read hitting a line whose dirty victim write-back is pending
     - ``top_flush_wb_pending_read``, ``top_victim_reread``, ``top_ord_o1``
     - the read is forwarded from the write-back buffer or parks until the
       B response, with and without a flush running, and returns the data
       of the last committed write; memory never sees a read of the line
       while its write is outstanding
   * - Uncorrectable error in a dirty victim, where poison must reach memory
     - ``top_ue_dirty_victim``
     - the write-back of the line, by a miss and by a CLEAN flush, carries
       WUSER poison on the bad word and the image data elsewhere; the error
       is logged and counted, and the line read back from memory is SLVERR
       with RUSER
   * - Exclusive pair whose line is evicted between its two halves
     - ``top_excl_evict``
     - the reservation survives the eviction and the exclusive write
       returns EXOKAY; a plain write between the halves makes it fail with
       OKAY and nothing written

Measured targets
----------------

Measured with seed 11, the same build options and plusargs as
``make test VARIANT=slc8 SEED=11`` and ``make test VARIANT=slc2 SEED=11``.
Each test prints its figure with that make target.

.. list-table::
   :header-rows: 1

   * - Item
     - Target
     - slc8
     - slc2
   * - Read-hit bandwidth, 128 B bursts (``top_hit_bandwidth``)
     - 115 (slc8), 29 (slc2) B/cycle
     - 128.0 B/cycle
     - 32.0 B/cycle
   * - Read-hit bandwidth, B2 bursts (``top_beat_mask_bandwidth``)
     - 115 (slc8), 29 (slc2) B/cycle
     - 128.0 B/cycle
     - 32.0 B/cycle
   * - Unloaded read-hit latency (``top_hit_latency``)
     - at most 16 cycles
     - 16 cycles
     - 16 cycles
   * - Memory read bandwidth under a miss stream (``top_memory_bandwidth``)
     - one beat per cycle per memory port
     - 62.3 of 64 B/cycle, 88 fills in flight per port
     - 15.9 of 16 B/cycle, 45 fills in flight
   * - Isolation (``top_isolation``)
     - equal hits, no evictions
     - 512 and 512 hits, 0 evictions
     - 128 and 128 hits, 0 evictions

Gate-level runs
---------------

``make gate`` puts the slice netlist of ``make synth-slice`` in place of
every slice of the top-level testbench, beside the RTL slice, and runs
``smoke`` and ``random_mix``. The netlist's outputs drive the design and are
compared with the RTL slice's outputs every cycle, and the model checks the
RTL slice's commits. Before that, Icarus takes the netlist alone from X
through reset and checks that every control output is known. With
``GATE_BLOCK`` only that check runs, on the routed netlist of one block. The
checks and the results are in the Synthesis notes (Gate-level run).

Open questions
--------------

- RRESP is SLVERR "when any word of the beat is poisoned". For a narrow
  transfer, does a poisoned word of the same 32 B internal beat outside the
  transfer count? We accept either.
- The ORD-L2 stimulus parks fifteen writes from port 0, but a port has a few
  write credits per slice. We spread the parked writes over the other ports.
- The ordering notes place the MSHR and write-back CAMs at T1, and the tag
  pipeline notes at T2. The model follows the tag pipeline notes, and the
  design commits a miss on a released line exactly 12 cycles after the B
  handshake, which the T1 placement would not allow.
- The memory port notes give B on ``wb_ack_valid_o`` of ``slc_mem`` two
  cycles after the handshake, but not that it reaches the slice in that
  cycle. The model assumes it does.
- The Walker notes do not say which setting a walk step carries when it is on
  the channel, or withdrawn and offered again, while a WALK_CFG change
  applies. The model accepts either setting for such a step.
- No rule bounds the release of a write-back entry that has forwards in
  cycles, because the end of a forward is not seen at the ports. The model
  takes the last R beat of the forwarded read as an upper bound, so its
  release check is exact only for entries without forwards.
- The commit trace does not show which commit owns a kept write-back entry
  or when a returned entry is free again. The model counts one more busy
  entry while a parked miss needing one or a waiting flush step may own it,
  and for three cycles after.

Not yet covered
---------------

- Functional coverage from the coverage database; the cover points above are
  checked by the tests themselves.
- The priority of queue heads over second candidates at a slice arbiter, and
  the wait bound of a head, cannot be seen at the ports. The crossbar unit
  test checks both (Crossbar and memory ports, Verification notes).

Formal proofs
-------------

``make prove`` runs every job in ``dv/formal`` with SymbiYosys and is part
of CI. Each job is a full proof in prove mode, by PDR or by k-induction, and
an undecided or failed job fails the target. The inputs of the unit are free
except for the interface rules of its neighbours, written as assumptions in
the job's harness. The same properties are concurrent assertions in the RTL,
so they also run in every Verilator bench.

=================  ==========================  ==================================================  ===================
Job                Unit and size               Property                                            Engine
=================  ==========================  ==================================================  ===================
``mshr_unique``    ``slc_mshr``, 4 entries,    no two open MSHRs hold the same line                k-induction, depth 4
                   2 targets
``mshr_retire``    ``slc_mshr``, 2 entries,    every MSHR retires within the bound of the MSHR     PDR
                   2 targets                   notes after its last fill beat
``replay_age``     ``slc_replay``, 4 entries   the oldest ready entry is offered, and a parked     PDR
                                               miss is never overtaken for an MSHR by a younger
                                               parked miss
``mask``           T3 lookup, replacement and  a committed allocation lies in the requester's      PDR
                   decision, slc2-sized        way mask as the tables stood at T3
                   lookup with stamps
=================  ==========================  ==================================================  ===================

Coverage
--------

``make coverage`` builds every testbench with Verilator's line and cover
property coverage (``--coverage-line --coverage-user``) and runs the same
lists as ``make test`` at seed 11, first for slc8 and then for slc2. The data
of every test is merged with ``verilator_coverage`` and a table of the files
of ``rtl/`` is printed, with the lines and branches hit, their totals and
percentages, and a total row. Builds, logs, the merged data and the annotated
sources are placed in ``build/coverage``. ``VARIANTS=slc8`` or ``TESTS=...``
narrows a run. ``COVERAGE_DIR`` places a run in another folder under
``build/``, ``COVERAGE_ALSO`` merges the data of a further folder into the
table, and ``COVERAGE_REPORT_ONLY=1`` merges and prints the data of an
earlier run without running anything. The target is 90% of the lines and
90% of the branches of ``rtl/``, with every exclusion given a reason below.

Coverage runs outside CI. Its last run, of both variants one after the
other with ``TEST_JOBS=3`` on a machine that was laying out two units and
running the gate-level tests at the same time, took 88 minutes, which is
more than the half hour CI aims at for all of its phases.

Verilator's figures mean the following:

- A line is a line of procedural code (always blocks, functions and tasks).
  Continuous assignments have no line points, so a file that holds only
  assignments (the ECC encoders, the packages of constants) is not in the
  table.
- A branch is one arm of an ``if`` or of a ``?:`` in procedural code. Case
  items are counted as lines.
- The instances of a module are merged. A line or branch is hit when any
  instance hit it.
- Combinational code is counted whenever it is evaluated, also in cycles in
  which its result is not used.
- A test that stops on an error writes no coverage data.

Results
~~~~~~~

We ran ``make coverage`` on commit 6c1aeb8, the registered block
boundaries, every test of both variants at seed 11. The tests of the
known-issues list failed as listed (``top_epoch_hold`` in slc8 and
``top_stress_long_waits`` in both); they end normally and their data are
merged. The tag pipeline was split into more files after this run, with
logic proven equivalent (Tag pipeline), so its line numbers below are those
of 6c1aeb8.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Variant
     - Passed
     - Failed
   * - slc8
     - 171
     - none outside the known-issues list; ``top_epoch_hold`` and
       ``top_stress_long_waits`` failed as listed
   * - slc2
     - 150
     - none outside the known-issues list; ``top_stress_long_waits``
       failed as listed

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Files
     - Lines
     - Branches
   * - all of ``rtl/``
     - 3,703 of 3,753 (98.7%)
     - 1,161 of 1,166 (99.6%)
   * - all of ``rtl/``, without the exclusions below
     - every line
     - every branch

Cover properties: all 54 ``SLC_COVER`` points were hit.

Files below 100% in lines or branches:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``rtl/port/slc_port.sv``
     - 11 of 15 (73.3%)
     - all
   * - ``rtl/csr/slc_csr.sv``
     - 188 of 218 (86.2%)
     - 49 of 50 (98.0%)
   * - ``rtl/slice/slc_mshr_mark.sv``
     - 40 of 44 (90.9%)
     - all
   * - ``rtl/port/slc_port_bresp.sv``
     - 69 of 73 (94.5%)
     - all
   * - ``rtl/slice/slc_replay.sv``
     - 119 of 125 (95.2%)
     - all
   * - ``rtl/pkg/slc_pkg.sv``
     - 47 of 49 (95.9%)
     - 3 of 4
   * - ``rtl/csr/slc_csr_errors.sv``
     - all
     - 13 of 14 (92.9%)
   * - ``rtl/slice/slc_tagpipe_alloc.sv``
     - all
     - 19 of 20 (95.0%)
   * - ``rtl/slice/slc_wb.sv``
     - all
     - 69 of 70 (98.6%)

Every line and every branch that was not hit is an exclusion below.

Gap tests
~~~~~~~~~

The following unit tests reach three points that an earlier run (commit
43e4e49) missed. They are in the run above.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Test
     - Point
     - Checks
   * - ``slice_err_bursts``
     - saturation of the loss count, ``event_lost_c``
     - ``slc_slice_err`` alone, with bursts from one to four sources at full
       and random rates against a model of the four-entry queues. Each event
       must be kept or dropped as the queue rule gives, kept events appear
       with their fields in source order two cycles after their grant, a
       grant is made in every cycle with an event queued, no source with an
       event queued goes four cycles without a grant, and the loss count of
       each cycle equals the drops of the cycle before.
   * - ``tagpipe_rcw``
     - ``OP_RCW`` committing ``OUT_SKIP``
     - Rewrites of held lines, of another way, of a line never cached, of a
       line evicted or flushed by the op just ahead, and 3,000 cycles of
       random ops on one set with rewrites among them. Outcome, fields,
       stamp and events of each rewrite and the whole tag array are checked
       against the model.
   * - ``slice_maint_init_stall``
     - stalled initialization step
     - No step is taken for 300 cycles after reset, then 30% are refused.
       Every set is initialized once, a refused step comes back unchanged,
       nothing else is offered, ``init_done_o`` rises eight cycles after the
       last step, and the walker keeps its schedule afterwards. The
       initialization checks run in every ``tb_maint`` test.

The loss count of ``slc_slice_err`` once saturated at 31 owed pulses, and
that branch is gone. The slice now reports the number of events dropped in
each cycle, which ``slice_err_bursts`` checks in every phase (Data array and
slice assembly, Error events).

Exclusions
~~~~~~~~~~

The following points are never hit by design or by the way Verilator
counts. Line numbers are those of commit 6c1aeb8, and a new run gives the
current ones in its annotated sources.

Verilator 5.052 never counts a block that ends in ``return``, although the
function runs. The first lines of ``decode`` in ``slc_csr`` counted
1,697,888 calls in the run on commit 43e4e49, and a small function with
three returning case items, called nine times over every selector, shows 0
on each of them.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - File
     - Lines
     - Reason
   * - ``rtl/csr/slc_csr.sv``
     - 99 to 130 but 121 and 124, with the ``if`` arm of 120
     - Returning case items of ``decode``.
   * - ``rtl/slice/slc_mshr_mark.sv``
     - 62 to 65
     - Returning case items of ``selects``.
   * - ``rtl/port/slc_port_bresp.sv``
     - 45 to 48
     - Returning case items of ``rank``.
   * - ``rtl/slice/slc_replay.sv``
     - 76 to 81
     - Returning case items of ``wait_met``.
   * - ``rtl/port/slc_port.sv``
     - 189 to 191, 193
     - ``legal_burst`` is called only by the assertions ``ar_legal_a`` and
       ``aw_legal_a``, and its case items return.
   * - ``rtl/slice/slc_wb.sv``
     - 637 (``if`` arm)
     - ``line_shared`` is assertion-only. The arm is the failure of
       ``lines_unique_a``.
   * - ``rtl/slice/slc_tagpipe_alloc.sv``
     - 209 (``else`` arm)
     - Saturation of the simulation-only age of a kept write-back entry
       at 4,096 cycles, which is the failure of ``keep_window_a``. The
       longest keep in the run is not printed by any test.
   * - ``rtl/pkg/slc_pkg.sv``
     - 23 and 24
     - ``port_data_width`` sets a parameter of ``slc_top`` and is evaluated
       at elaboration only.
   * - ``rtl/pkg/slc_pkg.sv``
     - 211 (``else`` arm)
     - ``slice_hash`` would take it only with no slice bits. Both variants
       have slice bits (3 and 1).
   * - ``rtl/csr/slc_csr_errors.sv``
     - 135 (``?:`` arm)
     - Saturation of the 32-bit lost-event count, which needs 2\ :sup:`32`
       lost events.
