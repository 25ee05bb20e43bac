Data array and slice assembly
=============================

Each slice keeps its 1 MiB of line data in four single-port banks
(``slc_data_array``) behind one in-order data op queue. Each bank is placed as
a compact group of macros (``slc_data_group``) with its own access and read
registers, and the four groups sit around the slice logic. The tag pipeline
decides every operation at T4 and hands the data work over as the registered
commit record. The data unit (``slc_data``) performs it one 32 B beat at a
time, so a slice reads at most one beat and writes at most one beat per
cycle.

``slc_data`` contains these parts:

===================  ==========================================================
Module               Work
===================  ==========================================================
``slc_data_seq``     commit decode, op queue (``slc_data_opq``), beat selection, response credits, launch flag, bank hazards, installs, stage flops of F, A, G, D and S1
``slc_data_info``    S1 fields of the ops in flight
``slc_data_write``   byte merge, merge stage M and write stage W
``slc_data_array``   SECDED encode, flight register, the four bank groups, central select, SECDED decode and select register
``slc_data_group``   reset leaf, launch select, access registers, macros, part select and read register of one bank
``slc_data_err``     error events and rewrite requests
``slc_data_fifo``    two-entry shift register FIFO of the merge landing and of the rewrite requests, whose head is its first entry
===================  ==========================================================

``slc_data`` itself holds the reset leaf of the centre, the write data buffer, the
merge landing and the S1 outputs. Every output of ``slc_data`` leaves a flop, a
RAM word or the select register, with at most a gate or a select by a
registered flag behind it, and no input reaches an output in the same cycle. The op, beat and
field records are declared in ``slc_data_pkg``.

``slc_slice`` assembles the slice around it: the read request queues, the
write ingress and write data buffer, the request arbiter, the tag pipeline,
``slc_maint``, ``slc_mshr``, ``slc_wb``, the per-port response and write ack
queues, and the merge of error events.

Array organization
------------------

The bank is selected by ``set[1:0]``. Each bank holds 8192 rows of 288 bits,
one row per beat, in four ``slc_ram_sp`` parts of 2048 rows. A part is one
row of eight ``fakeram7_2048x39`` macros, so a part's read word needs no mux
of its own.

==========  ======================================================
Field       Value
==========  ======================================================
bank        ``set[1:0]``
row         ``{set[9:2], way, beat}``, 13 bits
part        ``row[12:11]``, RAM instance ``g_bank[bank].u_group.g_part[part].u_ram``
part row    ``row[10:0]``
row word    four 72-bit codewords, word *i* in bits ``72i`` to ``72i+71``
codeword    ``{check[7:0], data[63:0]}`` from ``slc_ecc_data_enc``
word *i*    bytes ``8i`` to ``8i+7`` of the beat
==========  ======================================================

The macros have no write mask, so every partial beat is written as a
read-modify-write of the whole row.

Bank groups
-----------

A wire across the slice costs about 1 ns, so every group registers its own
accesses next to its macros and the wire from the centre gets a cycle to
itself. S0 decides an access and registers it centrally in the flight
register F, as a request bit per part and a part row address, with one copy
per group. In the next cycle F crosses over plain wire to the group, which
registers it at the end of the cycle. The S0 decision therefore never crosses
the die in its own cycle, and no hold reaches the group registers. The write
word is encoded once, centrally, by four shared encoders and registered at the
group that it writes.

Each group selects the word of the part it read into its own read register,
masking the parts that were not read because they drive undefined data. In
the next cycle (D) the four group read registers cross to the centre, meet at
a 4:1 select that follows the group loaded at the last edge, and pass the four
decoders, one per 72-bit word, into the central select register. At most one
read enters the groups per cycle, so at most one group register loads at an
edge.

The decoders sit in D so that the response, write-back and error outputs
leave the select register. In the placed unit with bank groups the wire and
the 4:1 select were done about 650 ps after the group register, and the
syndrome tree takes 528 ps at the slow corner (Synthesis, section Layout
results, Data unit), so D holds about 1.4 ns. In the netlist of ``make
pnr-check PNR_BLOCKS=data``, which has no wire, the slowest D path runs from a
group read register to the response code register in 931 ps (slc2) and 957
ps (slc8) at the slow corner, with the select done at 176 ps. The wire of the
placed unit adds about 470 ps to this, so D takes about 1.43 ns, against a
period of 1,667 ps. This must be confirmed by the next layout of the unit.
The slowest internal path of the unit is the S0 decision, from the op queue
count to the op queue entries, at 1,120 ps (slc2) and 1,077 ps (slc8) in the
netlist of commit 5605e59, read in OpenSTA.

Every part has its own control registers, so that no access flop drives more
than the eight macros of one part. The flops of one group are:

=========================  ====================  ======
Register                   Width                 Flops
=========================  ====================  ======
request                    1 per part            4
write enable               1 per part            4
part row address           11 per part           44
write word                 288                   288
group read register        288                   288
part read flags            4                     4
reset leaf                 1                     1
total                                            633
=========================  ====================  ======

The centre keeps these registers in the array:

=========================  ====================  ======
Register                   Width                 Flops
=========================  ====================  ======
flight register            4 + 11 per group      60
launch flag copies         1 per group           4
group select               1 per group           4
select register            256 + 32 + 12         300
total                                            368
=========================  ====================  ======

The select register holds the decoded data, the four syndromes and the
correctable, uncorrectable and poison flag of each word.

``slc_data`` takes the slice reset on ``rst_ni``. Each group holds its own
reset leaf (``slc_rst_stage``) for its request, write enable and flag
registers, and ``slc_data`` holds the leaf of the centre.

Write data buffer
-----------------

Write data waits in the slice's write data buffer until its op has been
performed. The buffer holds ``NUM_PORTS x WR_CREDITS`` lines (16 in slc8, 8 in
slc2) in one ``slc_ram_1r1w`` of 292-bit words (data, strobes and poison per
beat), addressed by ``{slot, beat}``.

- The ingress takes the lowest free line from a free-line vector when the
  first beat of a line op arrives. The beat is written into the buffer from
  a register of the glue in the next cycle. Beats of one op arrive back to back, so
  the later beat goes to the same line.
- A flag per line and beat records whether all 32 strobes were set. It lets
  the data op pick a plain write or a read-modify-write before the data is
  read.
- When the last beat is in, the header is written to a header RAM with one
  entry per line, and the slot joins the write queue of its port.
- A line is freed when the last beat of the data op that uses it leaves S1,
  after its last read of the buffer. A failed exclusive write or a write
  with an empty ``beat_mask`` sends a beat without access down the pipeline
  to free its line, so that lines are freed in op order.
  The glue registers the release, so ``wr_credit_o[port]`` pulses two cycles
  after it.

Request arbiter
---------------

Read requests wait in per-port queues of ``RD_CREDITS`` entries kept in one
``slc_ram_1r1w``, since the crossbar delivers at most one per cycle. The
arbiter is round robin over ``2 x NUM_PORTS`` requesters, the read queue and
the write queue of every port, so no port and no kind waits behind a busy
one. ``rd_credit_o[port]`` pulses in the cycle after a request leaves its
queue.

The request is offered to the tag pipeline from an output register, and
``req_ready_i`` comes from a flop of the tag pipeline's landing. Both RAMs are
mapped onto macros, and their read word is valid only in the cycle after the
read, so the word lands in the output register, or in a hold register behind
it when the output still waits.

- A read that arrives when the output register, the hold register and the
  RAM word are all free (or the output is taken in that cycle) and nothing is
  queued goes straight into the output register and is offered in the next
  cycle.
- A queued request is read from its RAM only while the output and hold
  registers have room for its word after this cycle's take. One request per
  cycle still flows while the tag pipeline takes every offer, and a queued
  request is offered two cycles after it wins the arbiter.

The popped entry is not read again, because its credit has already gone back
to the port and a new request may overwrite it.

Data op queue
-------------

``slc_data_seq`` decodes every commit into an op record and queues those that
need data work, four deep. Ops are performed in commit order, one beat access
per cycle. The queue (``slc_data_opq``) is a shift register, so the oldest
op and the one behind it are always in the same two entries.

=========================================  ==================================================
Commit outcome                             Data work
=========================================  ==================================================
``OUT_RD_HIT``                             read the beats in ``beat_mask``, critical beat first, to the port response queue
``OUT_WR_HIT``                             write the beats in ``beat_mask`` from the buffer line
``OUT_WR_MISS_FULL``                       victim read if ``victim``, then the full-line write
``OUT_WR_MISS_PARTIAL``                    victim read if ``victim``, then the buffer beats to ``slc_mshr`` (merge)
``OUT_WR_MERGE``                           buffer beats in ``beat_mask`` to ``slc_mshr`` (merge)
``OUT_WR_AROUND``                          both beats to ``slc_wb``, a beat outside ``beat_mask`` with no strobes
``OUT_RD_MISS``, ``OUT_FLUSH_CLEAN/INV``   victim read if ``victim``
``OUT_INSTALL``                            MSHR line buffer to both beats of ``way``
``OUT_RCW``                                read-correct-write of both beats of ``way``
``OUT_WALK`` with ``scrub``                scrub: read-correct-write of both beats of ``way``
``OUT_EXCL_FAIL``                          buffer line freed, nothing written
others                                     nothing
=========================================  ==================================================

A victim read covers both beats of the victim way, which is ``commit.way``,
and always comes before any write of the same commit to that way. Victim
beats carry full strobes and one poison bit per word to ``slc_wb``.

Two exceptions to commit order are allowed, and both let a hit read go
ahead:

- When the oldest op is a hit read that has not started and its port queue
  is full, the next op may go ahead of it if it is also a hit read and its
  own port has room. Two reads can trade places without changing what either
  returns, and they go to different ports, so every port still sees its
  responses in commit order.
- A hit read whose first beat was launched may pass a rewrite or scrub
  (``DOP_RCW``) that waits alone in the queue and has not started (T4
  launch, below). The rewrite only corrects words in place, so the read
  returns the same data and response code either way. Only the error
  reports could differ, and the read leaves them to the rewrite.

Fields that only S1 uses (``excl``, ``rb_slot``, ``wb`` and the line, 45
bits) are not kept in the queue and stage flops. At the commit
they are written into a 16-entry ``slc_ram_1r1w`` on a register file macro
(``slc_data_info``), and the op record carries the 4-bit entry number
instead. The entry is read in G and registered for S1, so that the response
and write-back outputs that carry these fields leave flops. A launched beat
is in A when its commit writes the entry, and the RAM returns the old word
for a read in the cycle of the write, so a read in A would miss it.

- Entries are taken from a free vector, lowest first.
- An op gives its entry back when its last beat leaves S1, or when it
  completes without a beat (an install).
- Entries are not freed in commit order, because hit reads can pass a
  waiting hit read or a rewrite.
- A commit arrives with at most three ops queued, and at most one op each is
  in F, A, G, D and S1, so at most eight entries are held when it takes one.

Pipeline
--------

The table gives every stage once, with the slice cycle in which the first
beat of a read hit is in it, counted from the request at the slice input:
the glue's output stage is cycle 1 and T0 to T4 are cycles 1 to 5. An
unloaded read hit is launched from T4 and skips S0 and F. A read hit that
finds data work ahead of it in the queue, in the commit of the cycle before,
or a write anywhere between F and M, is loaded. It is issued at S0 and takes
two cycles more.

==========  ==========================================================================  ========  ======
Stage       Work                                                                        Unloaded  Loaded
==========  ==========================================================================  ========  ======
T4          launch presented from the T4 flops, commit record registered                5         5
S0          pick the next beat of the oldest op, take a response credit for a hit                 6
            read, register the access in F
F           flight register, wire to the group access registers                                   7
A           macro access from the group registers                                       6         8
G           part select into the group read register, op field RAM read                 7         9
D           wire to the centre, 4:1 select and SECDED decode into the select            8         10
            register, response code and op fields registered
S1          push to the response queue, ``slc_wb``, the merge landing or the            9         11
            rewrite request queue, byte select of a write
queue head  response queue head of ``slc_slice_rsp``, read by the crossbar              10        12
M           merged beat registered at the centre (``slc_data_write``)
W           merged beat encoded and registered at its group
(W+1)       macro write
==========  ==========================================================================  ========  ======

From the AR handshake to the first R beat, an unloaded read hit takes 16
cycles and a loaded one 18. The 16 cycles hold wherever the walker is,
with walk steps that write nothing and with walk steps that restamp their
sets: a read whose line op reaches T0 0 to 8 cycles after the walk step of
its set takes 16 cycles, and so does a read of another set while the walker
restamps a run of sets (``make test VARIANT=slc8 SEED=11
TESTS='@(top_hit_latency|top_walk_hit_latency|top_walk_write_hit_latency)'``,
the first two in both variants). The same holds with SCRUB_EN set at
SCRUB_SHIFT 0 and 4, for reads of a scrubbed set, its scrubbed way included,
and of other sets while the walker scrubs (``top_walk_scrub_hit_latency``,
both variants). Walk steps that rewrite tag errors still
cost a read behind them up to 3 cycles (Known issues). At the data unit, a kept launch reaches its port queue three cycles after its
commit and an issued read five cycles after it.

The response code of a hit beat (``SLVERR`` for a poisoned word, otherwise
``EXOKAY`` for a clean exclusive read or ``OKAY``) is decided in D from the
decoded poison flags and the exclusive flag read from the op field RAM, and
registered beside the select register, so that every field of ``rsp_o``
leaves a flop.

Nothing past S0 stalls. A path is entered only with room reserved at its
end: a hit read with a response credit of its port, a merge beat with a free
merge landing entry. Write-back beats need no room, because ``slc_wb`` takes
one in every cycle (its ``wr_ready_o`` is tied high, and ``wr_ready_i`` is
only checked by an assertion). A commit that arrives with the queue empty is
issued at S0 in its own cycle.

A write beat takes each byte from the write data buffer or from the
corrected word. The byte selects depend only on the op and the strobes, so
the corrected word passes one mux on its way to M. Whether a rewrite writes
at all depends on the decode and goes only to the valid flag of M. M holds
274 flops (the 256-bit word, its four poison bits, the bank, the row and a
valid flag).

S0 holds the next beat in these cases:

- It reads a row that a beat in F, A, G, D or S1 will write. That write
  reaches the macros after the read, which reads two cycles after S0.
- It reads the bank of the write in M, which loads the group registers in
  the same cycle as F.
- It is a hit read and its port has no credit, or the response side asked
  for a free cycle in the cycle before (``rsp_hold_i``, registered).
- It is a merge beat and every merge landing entry is taken or reserved.
- A launched beat is kept in this cycle, because it takes this cycle's slot.

``data_ready_o`` is low while three or more ops are queued. It leaves a flop,
so the tag pipeline's hold is not timed through this cycle's commit.

Response credits
~~~~~~~~~~~~~~~~

The sequencer counts the free entries of every port response queue that it
may fill (``RSP_DEPTH`` less the spare entry that ``slc_slice_rsp`` keeps for
MSHR and write-back beats, so 7 of 8). It starts at zero after reset and
takes a credit per pulse of ``rsp_credit_i[port]``. A hit beat takes one at
S0, or when its commit keeps a launched beat, so the credit covers the beat
from S0 to the queue. A credit is out for eight cycles from S0 to the cycle
in which S0 can take it again, so seven credits give one port at least seven
beats in eight cycles from one slice. The credits, the room flags derived
from them and the registered hold are flops, so no input of the cycle takes
part in the S0 decision through them.

Merge landing
~~~~~~~~~~~~~

``slc_mshr`` takes a merge beat only in a cycle without a fill beat. Merge
beats therefore leave S1 into a two-entry FIFO (``slc_data_fifo``), which is
popped by ``merge_ready_i`` (a flop of the MSHRs). The FIFO is a shift
register, so its head is always the first entry, and ``merge_valid_o``,
``merge_mshr_o``, ``merge_beat_o`` and ``merge_o`` leave flops. A beat that
lands in an empty FIFO goes straight into the head and is offered in the
cycle after S1, and one beat can leave in every cycle. S0
counts the free entries with the beats in flight and issues a merge beat only
with one free. An install reads the MSHR line buffer only with the landing
empty, so every older merge is in the line buffer first, and the install read
never meets a landed merge at the MSHRs.

T4 launch
---------

A read hit in T4 presents its set, way and critical beat on ``launch_i`` from
the tag pipeline's T4 flops, one cycle before its commit reaches the data
unit. The launch bypasses S0 and F. Each group decodes it and selects it
over F into its access registers when the launch is valid and the data
unit's launch flag is set. The flag is a flop, set for the next cycle when
all of these hold in this cycle:

- S0 issues nothing, so F is empty in the launch cycle. Either the op queue
  is empty and the commit of this cycle has no data work, or the only data
  work is one rewrite that has not started, queued or arriving, and the
  rewrite hold (below) keeps it back in this cycle and the next;
- no full or partial write beat is in F, A, G, D or S1, nothing is in M and
  no install beat arrives, so no older write reaches the macros after the
  launched read or meets it at the group registers;
- every port has a response credit after this cycle's reservations;
- the response side asked for no free cycle in the cycle before.

A rewrite beat between F and S1 leaves the flag alone. If it writes, its
beat is in M in the launch cycle at the earliest and loads the group
registers a cycle after the launched read, and if the read meets its row
the read only has to leave the error report to the rewrite.

The flag and ``launch_i.valid`` are ANDed only at the 2:1 select in front of
the group access registers. In the next cycle the beat is in A and its
commit arrives. The beat is kept as the op's first beat when the commit is
valid with ``OUT_RD_HIT``, the same set and way, ``crit_beat`` equal to the
launched beat and that beat in ``beat_mask``, when its port has a credit,
when the commit of the launch cycle had no data work other than a rewrite,
and when the queue is empty or holds only a rewrite that has not started. A
kept beat takes the op's fields, entry and credit in that cycle and is not
issued again, and a second beat follows from S0 in the next cycle. Any other launch is dropped:
its read completes in the macros, but no stage carries it, so it never
reaches a response queue, the error log or a rewrite request.

The rule on the launch cycle's commit keeps a launch from passing an older
op that commits in that cycle, such as the install of the line or a write
hit to the beat. The tag pipeline will also leave ``launch_i.valid`` low in
the cycle after T4 sent a commit with data work other than a rewrite or
scrub (a registered bit of its own). The data unit does not rely on it, and
with it such a launch is never taken instead of taken and dropped. Both
forms are tested.

When the kept read finds a rewrite queued, the read's commit is the head
for that cycle and S0 issues nothing else. A read of one beat is then done,
and a read of two beats is queued behind the rewrite and worked on ahead of
it, as a read that passes a full port queue is, so its second beat follows
in the next cycle. The rewrite starts after it.

Rewrite hold
~~~~~~~~~~~~

A rewrite or scrub that waits alone in the queue does not start while the
read-ahead flag is set. The tag pipeline sets ``read_ahead_i`` for one cycle
after a non-exclusive read request was at T0, T1 or T2, and the sequencer
registers it once more, so that its copy is set from two cycles before such
a read is in T4 until that cycle. A rewrite that started two cycles before
the launch would still issue its second beat in the cycle before it, so the
hold starts one cycle earlier than the launch flag needs. After seven cycles
of waiting unstarted the rewrite is no longer held, so a stream of reads
never starves the walker's scrubs, and the hold is off while a second op is
queued.

Quiet reads
~~~~~~~~~~~

A launched read that meets the row of an older rewrite can read it before
the rewrite corrects it, and a read that passes a queued rewrite reads both
beats first. Such a beat is marked quiet in its stage record. A quiet beat
returns the corrected data and the usual response code, since SECDED
corrects the word and an uncorrectable word answers ``SLVERR`` as a poisoned
one does, but it logs no event and requests no rewrite. The rewrite reads
the row after it and reports what it finds, so the error log is the one that
commit order gives. The one exception is an uncorrectable word in a beat
that has no correctable word, which a rewrite that is not a scrub leaves as
it is. A quiet read still reports that word, as a read after the rewrite
would. A launched beat is quiet when the queued rewrite it passes has its
set and way, when a rewrite beat of its row is in G, D or S1, or when the
write in M or W has its row. A second beat issued ahead of a queued rewrite
is quiet when the rewrite has its set and way.

Because a launch finds F empty and no write due, at most one access reaches
a group per cycle and a launch never meets an S0 read beat at the central
select. The groups assert this at the select (``launch_alone_a``), the
sequencer asserts that F is empty and no write is staged at a taken launch
(``launch_alone_a``, ``launch_no_write_a``), and the array asserts that at
most one group register loads per cycle (``one_group_load_a``).

Flow control ports
------------------

The ports of ``slc_data`` and ``slc_slice_rsp`` that carry flow control are:

==========================  =========  ===============================  =========================================================
Port                        Direction  Type                             Use
==========================  =========  ===============================  =========================================================
``launch_i``                input      ``data_launch_t``                read hit in T4, taken at the group access registers
``read_ahead_i``            input      ``logic``                        a read request was at T0, T1 or T2, registered for the rewrite hold
``data_ready_o``            output     ``logic``                        a flop, low with three or more ops queued
``rsp_credit_i``            input      ``[NUM_PORTS-1:0]``              one response queue entry back per pulse
``rsp_hold_i``              input      ``logic``                        request for a cycle without a hit beat, registered at S0
``merge_valid_o``           output     ``logic``                        head of the merge landing
``merge_ready_i``           input      ``logic``                        from the MSHRs' fill register
``inst_rd_valid_o``         output     ``logic``                        a flop, never high while a merge beat is landed
``wr_ready_i``              input      ``logic``                        tied high by ``slc_wb``, checked only
``data_credit_o``           output     ``[NUM_PORTS-1:0]``              ``slc_slice_rsp``, a flop per port
``data_hold_o``             output     ``logic``                        ``slc_slice_rsp``, a flop
``mshr_ready_o``            output     ``logic``                        ``slc_slice_rsp``, the MSHR landing entry is empty
``wb_ready_o``              output     ``logic``                        ``slc_slice_rsp``, a flop, low with both landings taken
==========================  =========  ===============================  =========================================================

``rst_group_ni``, ``rsp_room_i``, ``rsp_reserve_o`` and ``rsp_reserve_port_o``
of ``slc_data`` and ``data_reserve_i``, ``data_reserve_port_i`` and
``data_room_o`` of ``slc_slice_rsp`` and ``slc_slice_glue`` are gone.

Installs
--------

An install reads the MSHR line buffer through ``inst_rd_*`` and writes both
beats. The request leaves a flop. The first read is requested from the cycle
after the install commit, when the MSHR has registered the close, and only
with F, A, G, D, S1 and M empty and the merge landing empty. Nothing else
issues until both beats are written. A returned beat is loaded straight into
W, skipping M, so the data never waits and never meets another bank access.
The MSHR's fixed read latency is two cycles, and an install then occupies the
data path for about seven cycles.

ECC and poison
--------------

Every bank read is decoded word by word. A poisoned word is stored with its
check bits XORed with ``DATA_POISON_MASK`` (``slc_ecc_data_enc``), so a
further single bit flip still decodes as uncorrectable.

===============================  ============================================================
Case                             Result
===============================  ============================================================
single-bit error                 corrected in flight, ``ERR_DATA_CE`` event
uncorrectable word               treated as poisoned, ``ERR_DATA_UE`` event
poisoned word                    poison bit set, no event
hit read with a poisoned word    ``SLVERR`` with the poison bits of the beat
hit read, clean, exclusive       ``EXOKAY``
word written with all 8 bytes    takes the poison of the write data
word written in part             poisoned if it was poisoned or the write data is
word not written by a RMW        rewritten corrected, uncorrectable words as poison
install                          poison of the MSHR line buffer word
===============================  ============================================================

Events and rewrite requests are built in ``slc_data_err`` from the beat in
S1. An event carries the set, way, line and the syndrome of the first failing
word. The line is the victim line for a victim read. A rewrite does not log
again the correctable error that requested it.

Correctable error rewrite
-------------------------

A hit read that corrects a word requests a rewrite of its line through
``rcw_o``. The tag pipeline checks that the way still holds the line and
commits ``OUT_RCW``, which comes back through the same queue. The rewrite
reads both beats and writes back only a beat that still has a correctable
error, so a write that landed in between is never undone. Requests wait in a
two-entry ``slc_data_fifo``, so ``rcw_valid_o`` and ``rcw_o`` leave flops and a
request reaches them in the cycle after S1. A request that finds it full is dropped, because the error
stays corrected on every read and is logged again, and only the early repair
is lost.

Data scrub
----------

A walk step that commits with ``scrub = 1`` queues a scrub of ``(set, way)``
like a rewrite. It reads both beats in queue order and writes a beat back when
it has a correctable or an uncorrectable word. Corrected words are rewritten
with fresh check bits and uncorrectable words are rewritten as poison, so
later reads see poison and log nothing further. A beat without either is not
written, and poisoned words stay as they are. Unlike a rewrite, a scrub logs
every error it finds, one event per beat with the set, way, the line from
``commit.line`` and the syndrome of the first failing word.

Response queues and acks
------------------------

Each port has a read response queue of eight beats at the slice
(``slc_slice_rsp``). The head of every queue is a register that the crossbar
reads, and the beats behind it are kept in one ``slc_ram_1r1w`` of 270-bit
entries (the port is implied by the queue) for all ports, mapped onto macros.
The array has eight entries per port, a full queue, because a head can leave
in a cycle in which no array word reaches it, and a beat pushed in that cycle
must still find a slot.
Three sources feed the queues, at most one beat per cycle in total.

- Hit read beats come with a credit that the data unit took at S0 or at the
  keep of a launched beat, so they are always taken, five or three cycles
  after their commit.
- MSHR target beats and write-back forwards take the cycles without a hit
  beat and alternate between themselves. Each needs a spare entry of its
  port (``SPARE``, one per port).
- When one of them loses to a hit beat while its port has a spare entry, the
  queue asks the data unit for a free cycle (``data_hold_o``, a flop). The
  request is not repeated for seven cycles, the time the gap takes to reach
  S1.

Each port has eight entries. After reset, one is kept as the spare and the
other seven are handed to the data unit on ``data_credit_o[port]``, one per
cycle. An entry that leaves the head refills the spare if it is short, and is
otherwise sent back to the data unit. Every credit pulse leaves a flop, and
the pop that frees an entry only loads that flop.

The MSHR input has one landing entry, and its ready is that entry's empty
flag. An accepted beat goes straight into the arbitration and, if it wins,
into the head or the array in the same cycle. Only a beat that loses is
landed, and it then competes from the landing while the ready is low.

Write-back forwards are read from the line buffer macro of ``slc_wb`` and
cross the 670 ps wire from the far corner of the glue, so ``wb_rsp_i``
arrives too late for the arbitration. Every forwarded beat is therefore
written into one of two landing entries first and competes from there in
the next cycle. The forward path gains one cycle, which no read-hit
figure includes. ``wb_ready_o`` comes from a flop and is high while at most
one entry is taken, so a stream of forwards still moves one beat per cycle
when the queues take them. Neither ready depends on a valid of the
same cycle.

The data unit's credits count only entries of the queues, and a beat in
either landing holds no entry until it wins, when it takes the spare entry
of its port. The landings therefore leave the credit count unchanged.

A beat is written straight into an empty or leaving head when its queue has
nothing stored, so an unloaded beat leaves in the cycle after its push.
Otherwise it is stored in the array. The array is read once per cycle, and
the choice sees only registered state, because the crossbar's pops arrive
late in the cycle:

- A port whose head is empty and that has beats stored beyond the one in
  flight is served first.
- Otherwise the next beat of a port that has beats stored beyond the one in
  flight is fetched ahead, taking the ports in turn, so a head that leaves is
  refilled in the next cycle.
- A fetched beat that finds its head still full is dropped and read again.
  Only the read address steps past a beat that loads in the same cycle.
- The heads share one load source. A beat pushed in a cycle in which a head
  loads from the array is stored, even when its own head is free, so that a
  stream of beats to one port never starves the others.

Write acks come from the tag pipeline at commit, at most one per cycle, into
per-port queues of ``WR_SLOTS`` entries. The queues share one
``slc_ram_1r1w`` with a head register per port. A port whose head is taken
gets its next ack from the RAM in the following cycle. When two ports are
refilled in the same cycle the higher port waits one cycle.

Error events
------------

The tag pipeline, ``slc_data``, ``slc_mshr`` and ``slc_wb`` each report at most
one event per cycle. Each source has a four-entry queue kept in its own small
RAM, and a round-robin arbiter moves one event per cycle to the registered
``err_evt_o``. The granted event is read from its RAM in the grant cycle, so
it reaches ``err_evt_o`` two cycles after the grant. An event
that finds its queue full is dropped, and ``err_lost_o`` gives the number of
events dropped in the cycle before (0 to 4), so a burst of drops is counted
exactly. Only a burst of errors from several sources at once can fill a
queue.

The sources are:

- tag CE and UE from the tag pipeline;
- data CE and UE from hit reads, victim reads, rewrites and scrubs;
- ``ERR_FILL`` from ``slc_mshr`` after the last beat of a failed fill;
- ``ERR_WB_RESP`` from ``slc_wb`` in the cycle after a SLVERR or DECERR B
  response, with the line address.

A victim read that finds an uncorrectable word sends it to ``slc_wb`` with its
poison bit set, and the write-back carries it to memory on WUSER.

Verification
------------

==========================  =========================================================================
Test                        What it checks
==========================  =========================================================================
``ecc_data_secded``         every single flip corrected and every double flip detected over corner, random and near-mask values, poison recognized, and poison plus any single flip never clean or correctable
``data_random``             40,000 random commits against a word-level model of the array, with response credits handed out and returned after random delays, random free cycle requests, merges and install reads taken in random cycles, bank reads counted against the beats the model needs, every hit beat matched to an earlier credit of its port, and an unloaded hit beat five cycles after its commit, or three when launched
``data_install_latency2``   the same with a two-cycle install read
``data_errors``             single and double flips injected into the banks, flips on poisoned words, rewrites committed from the requests, scrubs (3 percent of commits in every ``data_*`` test) that repair and log what they find
``data_random_launch``      ``data_random`` with 60 percent of hit reads launched (most of them matching, the others held in T4, on a corrected way or on a later beat) and launches ahead of other ops, checked as described below
``data_random_launch_tag``  the same, with the launch left out in the cycle after a commit with data work, as the tag pipeline's registered bit does
``data_errors_launch``      ``data_errors`` with the same launches
``data_launch_stream``      400 one-beat hit reads to one bank and across banks two idle cycles apart, every one of them launched and kept, 400 more back to back, then 1,600 reads of one and two beats with and without load, half of them among full and partial write hits of the same bank, which must see launches refused for want of a credit and on a free cycle request
``data_launch_stream_tag``  the same with the tag pipeline's bit
``data_merge_landing``      400 merge, write-around and victim ops with merges taken in 40 percent of cycles and launched and issued reads and installs behind them, which must fill the merge landing and keep a landed beat waiting
``data_launch_drop``        120 unloaded launches with an exact count of launches dropped and kept: T4 holds of one to three cycles with and without a repeated launch, a corrected way whose launched row holds an uncorrectable word, commits with another outcome (exclusive failure, no data work, write hit, victim read), a beat that is not first, and a free cycle request in the launch cycle, which must not drop it
``data_launch_behind``      360 launched reads of the row of an install, a read-modify-write or a read-correct-write of a planted correctable error, 0 to 11 cycles behind it
``data_launch_r2``          240 read hits committed one cycle after the install of their line or after a full or partial write hit to their beat, launched in the cycle of that commit: none kept, each dropped, and the data new
``data_launch_r2_tag``      the same with the tag pipeline's bit: none taken
``slice_rsp_random``        ``slc_slice_rsp`` alone: 60 phases of random hit beats sent on credits five cycles after the credit is taken, random MSHR and write-back beats held until taken and random pops per port, every beat checked in order per source and port, all credits back at the end, which must land an MSHR beat, hold beats in both inputs' landings together, fill both write-back entries, take a write-back beat while another leaves, leave a landing, empty the spare entry of a port, leave out a hit beat on a free cycle request and run the hit beats out of credits
``data_launch_errors``      120 launched reads of a beat with one or two flips planted in one word, each kept, corrected and logged with a rewrite request, or poisoned with ``SLVERR``
``data_scrub_pass``         420 launched reads one to seven commits behind a scrub or rewrite of another set or of their own line, with a correctable or uncorrectable word planted in either beat: every read kept, passing exactly when the rewrite waits unstarted, the exact event count of commit order, and the row found repaired by a later read
``data_scrub_hold``         80 rewrites under a constant read-ahead flag: one alone starts exactly seven cycles after its commit, and at most nine with launched reads passing it
``data_scrub_stale_port``   120 launched reads one to three commits behind a scrub or rewrite whose port field names another port, in slc2 two times in three a port the variant lacks: every read kept on a credit of its own port and passing, and the rewrite started after it
``data_rmw_behind``         240 partial write hits, each followed 0 to 11 cycles later by an issued or a launched read of its row, which must return the merged data
``slice_smoke``             read miss, fill, install and hits, full and partial write hits, fetch and merge, write-around and unloaded hit latency, then 20,000 random ops on 40 lines in two sets against a memory model
``slice_req_random``        ``slc_slice_req`` alone: 4,000 reads and 4,000 line writes from random ports while the tag pipeline is ready in 10 to 100 percent of cycles, every request against a per-port queue of what was sent, buffer data, line reuse and the return of every credit
``slice_err_bursts``        ``slc_slice_err`` alone: bursts from one to four sources against a model of the four-entry queues, every event kept or dropped as the queue rule gives, kept events in source order two cycles after their grant, the loss count of each cycle equal to the drops of the cycle before
==========================  =========================================================================

In every ``data_*`` test the testbench works out each cycle, from the launch
rule, the op queue count, the stage registers and its own count of the
credits, the launch flag of the next cycle, and from the commit it sends
whether a taken launch is kept. A choice of the data unit that differs is an
error. A kept first beat must reach its port queue exactly three cycles after
its commit, and any other first beat no sooner than five. Every dropped launch
must show as one more bank read. ``data_launch_behind`` fails unless launches
were refused behind a queued op, on a write between F and M, on a write in M
alone and, without the tag pipeline's bit, dropped behind a commit with data
work. ``data_rmw_behind`` fails unless a read was held at S0 on the row of the
write in M and a launch was refused on a write in M alone.

These tests passed in slc8 and slc2 (two ports, eight buffer lines) on seeds
11, 1 and 2 before scrubs were added, and ``data_errors`` and ``slice_smoke``
also on 60 further seeds in each variant. With scrubs the ``data_*`` tests
were run in slc8 on seed 11 only. The slice test has no error injection and
no exclusive accesses. Its walker runs, but no flush is started.

With the access flops and the response array, the ``data_*`` tests passed in
both variants on seeds 1 to 5 and 11, under the RAM model that drives X
outside the valid read cycle and under the earlier model that held the last
word. ``slice_req_random`` passed in slc8 and slc2 on seed 11 and in slc8 on
seeds 1 to 20 under both models. The request intake without its hold
register fails it under the X model.

With the banks split into parts, the shift-register op queue and the op
field RAM, the ``data_*`` tests passed in both variants on seeds 1 to 5 and
11, and the ``slice_*`` tests in both variants on seed 11 and
``slice_smoke`` in slc8 on seeds 1 to 3. ``data_errors`` reaches the RAM
parts through the back door of its testbench, so its injections cover the
new hierarchy. The slc8 regression on seed 11 passed every test outside the
known-issues list, among them ``top_scrub`` and ``top_err_log``, which plant
data errors through the top-level back door, and a read-hit latency of 15
cycles (``top_hit_latency``). slc2 was not run at the top level, because
nothing in these changes depends on the variant.

With the bank groups and the T4 launch, every ``data_*`` test passed in slc8
and slc2 on seeds 11 and 1 to 5 (``make seeds VARIANT=slc8 SEEDS="11 1 2 3 4
5" TESTS='data_*'``, and the same for slc2). Nine faults placed by hand in
copies of the RTL were each caught by at least one of them: no capture of
the word in G, no row check against G for a launch, no bank check against
S1, a kept launch under ``rsp_hold_i``, S0 not held while a launch is kept,
no fields for a launched beat that stalls in A, no repeat of a held read,
the wrong launched row, and the op RAM read in A. ``make lint`` and
``make elab`` pass in both variants. Of the ``slice_*`` tests in slc8 on
seed 11, all but ``slice_smoke`` passed. ``slice_smoke`` finds the unloaded
hit 10 cycles after its request against its limit of 9, because
``launch_i`` is tied low, and its random part passed. For the same reason
``make test VARIANT=slc8 TESTS='top_hit_latency'`` measured 16 cycles from
the AR handshake to the first R beat. ``top_scrub`` and ``top_err_log``,
which plant data errors through the top-level back door into the new group
hierarchy, passed in slc8 on seed 11.

With the decode stage and ``launch_i`` driven by the tag pipeline, every
``data_*`` test passed in slc8 and slc2 on seeds 11 and 1 to 5 (``make seeds
VARIANT=slc8 SEEDS="11 1 2" TESTS='data_*'``, then ``SEEDS="3 4 5"``, and the
same for slc2).
A fault placed by hand, no row check against D, was caught by
``data_launch_behind`` and ``data_random``. The ``slice_*`` tests passed in
slc8 and slc2 on seed 11 (``make test VARIANT=slc8 TESTS='slice_*'``), and
``slice_smoke`` found the unloaded hit 10 cycles after its request in both.
``make elab`` passes in both variants. In ``make lint`` Verilator and slang
pass in both variants, and the format check passes for the data unit files.

At the top level, ``make test VARIANT=slc8
TESTS='@(top_hit_latency|smoke_latency|perf_latency|top_smoke|top_hit_write_alternate)'``
failed in every test at the first clock edge, on ``one_part_a`` of a bank
group. The group reset leaves come from ``slc_rst_stage`` flops, which start
at a random value, and the top-level testbench asserts reset only after that
edge, so the group assertions run on state that was never reset. The same
binary run with zero initial values (``+verilator+rand+reset+0``) passed all
five tests, and ``top_hit_latency`` measured 16 cycles from the AR handshake
to the first R beat. The top-level tests were not run in slc2.

With the merge stage M, every ``data_*`` test passed in slc8 and slc2 on
seed 11 (``make test VARIANT=slc8 TESTS='data_*'``, and the same for slc2),
and ``make lint`` and ``make elab`` pass in both variants. A copy of the RTL
without the bank check against M failed ``data_random``,
``data_launch_behind`` and ``data_rmw_behind`` in slc8, the last with stale
data returned for the row of the partial write. ``slice_smoke`` passed in
both variants (``make test VARIANT=slc8 TESTS='slice_smoke'``) and found the
unloaded hit 10 cycles after its request. The top-level tests were not run
on the merge stage.

With the flight register, the decode in D, the response credits, the merge
landing and the launch flag, every ``data_*`` test and ``slice_rsp_random``
passed in slc8 and slc2 on seeds 11, 1 and 2 (``make seeds VARIANT=slc8
SEEDS="11 1 2" TESTS='@(data_*|slice_rsp_random|slice_smoke)'``, and the same
for slc2), after ``data_launch_stream`` got its directed credit and free slot
parts, which were run on seeds 11 and 1 to 3. ``slice_smoke`` passed in both
variants and found the unloaded hit 10 cycles after its request. Copies of
the RTL without the row check against S1 failed ``data_random``,
``data_rmw_behind`` and ``data_launch_behind`` on stale data, and a response
queue that never refills its spare entry failed ``slice_rsp_random``.
``make lint`` passes.

At the top level on seed 11 (``make test VARIANT=slc8
TESTS='@(top_*|smoke*|perf_*)'``), every slc8 test outside the known-issues
list passed. In slc2 every test passed except ``top_read_queue_same_slice``,
which misses its cover point of a write landing between two reads of one
port to its line, while the data it checks is right. Its stimulus now
sweeps the write across the reads and reaches that case again (Test plan).
The figures were:

====================  ==================  ==================
Test                  slc8                slc2
====================  ==================  ==================
perf_latency          16 cycles           16 cycles
smoke_latency         16 cycles           16 cycles
top_hit_latency       16 cycles           16 cycles
perf_read_bw          127.5 B/cycle       32.0 B/cycle
perf_read_bw_32b                          32.0 B/cycle
perf_read_bw_offset   128.0 B/cycle
top_hit_bandwidth     127.8 B/cycle       32.0 B/cycle
====================  ==================  ==================

With the write-back landings in ``slc_slice_rsp``, the glue passes its
boundary check before placement in both variants, with +16.5 ps in slc2
and +14.8 ps in slc8, both on flop outputs (``make pnr-check VARIANT=slc2
PNR_BLOCKS=glue``, and the same for slc8). ``wb_rsp_i`` now meets only the
landing flops. Every ``slice_*`` test
passed in both variants at seed 11, and so did ``smoke_basic``,
``smoke_random``, ``smoke_latency``, ``top_smoke``, ``top_hit_latency``,
``perf_latency``, ``perf_read_bw``, ``perf_mem_bw``, ``perf_isolation``,
``top_stress_wb`` and ``top_rready_stall``, with ``perf_read_bw_32b`` in
slc2 and ``perf_read_bw_offset`` and ``top_flush_walker`` in slc8. The
read-hit latency stayed at 16 cycles, and ``perf_read_bw`` gave 127.4
B/cycle in slc8 and 32.0 B/cycle in slc2. The other top-level tests were not
run on this change.

With the merge landing and the rewrite requests in ``slc_data_fifo`` and the
response code registered in D, ``make pnr-check PNR_BLOCKS=data`` passes in
slc2 and slc8, with a worst slack of 32.8 ps and 32.9 ps, both on the beat
bit of ``rsp_o``. Before, it failed in both on the select by the FIFO head
pointer in front of ``merge_o`` (-161.7 ps in slc2, -126.4 ps in slc8) and
``rcw_o`` (-99.4 ps), and on the poison OR and response select behind the
select register in front of ``rsp_o`` (-24.6 ps). No latency or bandwidth
count changes. Every ``data_*`` test passed in both variants on seeds 11 and
1 to 3 (``make seeds VARIANT=slc2 SEEDS="1 2 3" TESTS='data_*'``), and
``slice_smoke`` passed in both with the unloaded hit 10 cycles after its
request. At the top level on seed 11, ``make test
TESTS='@(smoke_basic|smoke_random|smoke_latency|top_hit_latency|perf_*|top_hit_bandwidth|top_hit_adjacent|top_rready_stall|top_stress_wb|top_scrub|top_err_log|top_excl_race)'``
passed every test in both variants:

====================  ==================  ==================
Test                  slc8                slc2
====================  ==================  ==================
perf_latency          16 cycles           16 cycles
smoke_latency         16 cycles           16 cycles
top_hit_latency       16 cycles           16 cycles
perf_read_bw          127.4 B/cycle       32.0 B/cycle
perf_read_bw_32b                          32.0 B/cycle
perf_read_bw_offset   127.9 B/cycle
top_hit_bandwidth     127.8 B/cycle       32.0 B/cycle
====================  ==================  ==================

The unit testbench holds ``rcw_ready_i`` high, so a rewrite request that
waits at the head is not exercised there. The same FIFO waits at the head of
the merge landing in ``data_merge_landing``.
