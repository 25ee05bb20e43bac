MSHRs and write-back entries
============================

Each slice has 24 MSHRs (``slc_mshr``) and 16 write-back entries (``slc_wb``).
Both keep their control state and the CAM in flops and their line data in
1R1W SRAM through ``slc_ram_1r1w``. Both act on the registered commit record
of the tag pipeline (``commit_i``), which trails the T4 decision by one cycle.
The tag pipeline holds the free vector of both units. It picks an entry at
T4, sends it in the commit record (``commit_i.mshr``, ``commit_i.wb``), and
gets it back from ``freed_o``.

Each unit is a layout block of its own. Every output leaves a register or a
RAM read port, with at most a gate behind it, and no input reaches an output
in its own cycle. Each unit takes the slice reset on ``rst_ni`` and holds its
own reset leaf (``slc_rst_stage``), so its flops leave reset one cycle after
``rst_ni`` rises.

MSHR entries
------------

An entry holds the line, set, allocated way, partition, the no-allocate flag,
a target list of up to four reads and the progress of its fill and install.
Only what a CAM, an arbiter or the release reads every cycle is kept in flops:
the line key and way, the control state, and the beat order of each target.
Everything else is in 1R1W arrays mapped onto macros:

==================  ========  ===========================================
Array               Size      Contents
==================  ========  ===========================================
Targets             96 x 9    Port, read return slot and exclusive flag
Install place       24 x 52   Line, set, way and partition
Error place         24 x 48   Line, set and way, for the fill error event
Mark place          24 x 42   Line, way and partition, for the flush marks
Fill queue          32 x 40   Fill requests in allocation order
Line buffer         48 x 300  One word per entry and beat (below)
==================  ========  ===========================================

We keep three copies of the place because the install request, the error
event and the flush mark compare read it at unrelated times. The install
place is read for the selected entry in a read stage, again in every cycle
that the entry waits there, and the word then moves into the request
register. The fill queue keeps its head request in a register and reads the
word after the head in every cycle, so its read address never waits for
``fill_req_ready_i``, which comes from the memory port. A fill request pushed
into the word that is being read in the same cycle is taken from a bypass
register instead, because that read returns the old word, and one pushed into
an empty queue goes straight to the head register. The head then moves into
an output register, which drives ``fill_req_o`` and takes the next head in
the cycle that its request is sent, so requests still leave one per cycle.
No output of either unit is read straight from a RAM, apart from the
forwarded beats of the write-back buffer.

``slc_mshr`` decodes the commit record, arbitrates the line buffer port and
connects these units:

=========================  =====================================================
Module                     Contents
=========================  =====================================================
``slc_mshr_state``         Entry flags, fill and install progress, merges owed,
                           read target count and release
``slc_mshr_cam``           Line keys and ways, the registered line match and
                           ``fill_pending``
``slc_mshr_serve``         Target array, beat order, target responses served,
                           response arbiter
``slc_mshr_install``       Install arbiter, selected request, install place
``slc_mshr_fill_queue``    Fill requests in allocation order
``slc_mshr_mark``          Flush marks
``slc_mshr_buf``           Line buffer, merge logic, response output register
=========================  =====================================================

The merges owed, the read target count and the targets served change for at
most one entry per event in a cycle, so each is read through a one-hot mux and
updated by one shared adder rather than an adder per entry.

The line buffer word has these fields:

================  =====  ====================================================
Field             Bits   Meaning
================  =====  ====================================================
``data``          256    Merged beat, written bytes over fill bytes
``written``       32     Bytes written by merged writes
``fill_poison``   4      Poison of the fill beat, one bit per 64-bit word
``write_poison``  4      Poison carried in by merged writes
``covered``       4      Words written whole by a single write
================  =====  ====================================================

A per-entry flag records which beats have been written since allocation, so
the masks of the previous owner are read as zero and the RAM never needs
clearing.

Life cycle
~~~~~~~~~~

#. **Allocate.** ``OUT_RD_MISS``, ``OUT_RD_MISS_NOALLOC`` and
   ``OUT_WR_MISS_PARTIAL`` allocate ``commit_i.mshr``. A read becomes target 0.
   The fill request is queued in allocation order with the critical beat of
   the read, or beat 0 for a write miss.
#. **Merge.** ``OUT_RD_MERGE`` appends a target. ``OUT_WR_MERGE`` marks the
   entry dirty and adds the beats of ``commit_i.beat_mask`` to the merges owed.
   A partial write miss owes its own beats the same way.
#. **Fill.** Fill beats are accepted in either order, every cycle. Each beat
   is registered on arrival and takes the line buffer port in the next cycle
   for a read-modify-write of its buffer word.
#. **Serve.** Once both fill beats are in and no merge is owed, the targets
   are answered in list order from the line buffer.
#. **Install.** An allocating entry requests an install op once both fill
   beats are in, whether or not merges are still owed. The data array performs
   owed merges ahead of the install reads because its op queue is in commit
   order, and waiting for them would let a stream of write merges hold the
   install back for as long as the stream lasts. Its commit
   (``OUT_INSTALL`` or ``OUT_INSTALL_DROP``) closes the entry, and after
   ``OUT_INSTALL`` the data array reads both beats through ``inst_rd_*``.
#. **Retire.** The entry is ready to free when every target beat has been
   read out of the buffer and has landed in the response output register,
   and when the install has committed and both install reads are taken (or
   the install was a drop). ``freed_o`` pulses from a register in the next
   cycle, which is the last cycle the entry is valid. A commit in the cycle
   after the pulse can allocate the entry again.

A no-allocate entry skips the install and stays matchable until its release.
The write merge rule of the tag pipeline means a no-allocate entry never takes
a write, because its primary op is a read.

CAM
~~~

The CAM compares the line of the op in T1 (``lookup_line_i``,
``lookup_set_i``) and registers the answer, which ``cam_o`` shows in the next
cycle, when the op is in T2. The tag pipeline must drive the lookup from its
T1 register and keep the answer of the cycle in which the op enters T2, since
``cam_o`` then moves on to the next op.

``cam_o`` looks only at open entries, so an entry leaves the CAM at its
install commit. ``fill_pending`` has the allocated way of every open
allocating entry whose set equals ``lookup_set_i``. The answer shows the
entries as they are in the lookup cycle. It leaves out an entry whose
``freed_o`` is high in that cycle, because the tag pipeline drops a hit only
on a pulse it sees while the op is in T2 to T4. It does not show a commit of
the lookup cycle. This is safe because an op of the committing set is held
at T0 while that op is in T1 to T4, so no op of that set is in T1 when the
commit is on ``commit_i``.

The CAM keeps only the line bits above the low ``SLICE_BITS`` (31 bits in
slc8, 33 in slc2), as the write-back CAM does. Every line held here maps to
this slice, and the slice hash gives the low bits from the others, so the
shorter compare hits the same entries. The low ``SET_W`` bits of that key are
the set. They are compared once with ``lookup_set_i`` and the result serves
both the line match and ``fill_pending``, so the line match relies on
``lookup_set_i`` being the set of ``lookup_line_i`` for every request op.
The tag pipeline drives both from the same op, and maintenance ops, whose
line is not defined, read only ``fill_pending``. ``alloc_set_a`` checks that
every allocation carries the set of its line.

Merge rules and poison
~~~~~~~~~~~~~~~~~~~~~~

Writes merge only into an entry without read targets, so every target sees
every write merged before it and one buffer per entry is enough. Merge data
arrives from the data array queue in commit order, one transfer per beat of
the write's beat mask. Written bytes win over fill bytes whatever the arrival
order.

Poison is kept per 64-bit word. The fill counts as older than every merged
write, whatever the arrival order, so the result is the same as applying the
writes in commit order to the filled line:

- A write that covers all eight bytes of a word sets its write poison to the
  write's poison bit and marks the word covered. A write that covers part of a
  word can only add poison.
- A fill word keeps its poison unless one write covered it. Two partial writes
  that together cover a poisoned word leave it poisoned, as they would on a
  hit.
- A beat read out carries ``write_poison | (fill_poison & ~covered)``.

Error fills
~~~~~~~~~~~

The first SLVERR or DECERR on either fill beat marks the entry failed and is
kept as its response code. One ``ERR_FILL`` event with line, set and way is
raised three cycles after the last fill beat arrives.

- Without merged writes the install carries ``error = 1, dirty = 0`` and the
  tag pipeline drops the way.
- With merged writes it carries ``error = 1, dirty = 1`` and the line stays
  installed dirty. Every word that no single write covered is then poisoned
  in the install data.
- Read targets get the memory's response code, with the buffered poison bits
  and no extra poison.

A target of a good fill gets SLVERR when its beat has a poisoned word, EXOKAY
for an exclusive read and OKAY otherwise.

Responses and install reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A target gets only the beats in its beat mask, critical beat first, and
``last`` on its final beat. Targets of different entries are served round
robin, one beat at a time. The beat order of every target is in flops because
it picks the buffer address. Port, slot and exclusive flag are read from the
target array together with the buffer word and join the beat in the buffer's
access stage. The line buffer read port goes to a registered fill beat
first, then a landed install read, then a merge, then an install read, then
a response. An install read that arrives together with a merge is taken and
lands in a register, and it takes the port in the next cycle without a fill
beat. ``merge_ready_o`` and ``inst_rd_ready_o`` come from registers and are
low in the cycle after a fill beat arrives and while a landed install read
waits.

A response beat goes to one output register, which drives ``rsp_o``. A beat
is read only in a cycle in which that register is empty or is being taken,
and its word lands in the register in the next cycle. If the register is
still held then, the word is dropped and the beat is read again from a retry
register, ahead of every other response, because its target has already
moved on. Its entry is not released while the beat is in the access stage or
waits for the retry. Unloaded, a response beat is on ``rsp_o`` two cycles
after the arbiter picks it, as before. Under backpressure a drop costs the
cycles until the port and the output are free again.

Install read data appears two cycles after the install read takes the line
buffer port, with all strobes set. That is two cycles after the ``inst_rd``
handshake, or later when the read landed. Data comes back in handshake order.

The install request names the entry chosen round robin and holds it until
taken. The chosen entry spends one cycle in the read stage while its place is
read, so a request is shown two cycles after its entry is filled at the
earliest, and the request register loads from the read stage whenever it is
empty or taken. Its ``dirty`` and ``error`` bits come from registers that follow the
entry's flags. A write merge that commits into the entry while the request
waits sets ``dirty`` from the next cycle, and the request stays up. The tag
pipeline holds a taken install in a landing register until it can issue it,
and ops on the line can commit meanwhile. It must therefore set ``dirty``
itself on the install op for every ``OUT_WR_MERGE`` into that entry that
``commit_i`` carries from the handshake cycle until the op issues. Such a
merge is accepted like any other, and the data array performs it ahead of
the install reads.

Retirement bound
~~~~~~~~~~~~~~~~

An entry retires within ``ENTRIES * (BEATS * TARGETS + 1) + 8`` counted
cycles after its last fill beat, 224 with 24 entries of four targets. The
bound covers two beats for each of four targets of every entry in the round
robin and one install grant per entry, and the last term the release. A cycle
is counted only when the MSHR's outputs are accepted and nothing outside it
holds the entry back. A cycle is not counted while:

- merge data is owed to the entry;
- ``rsp_valid_o`` is held by a low ``rsp_ready_i``, or a beat that the held
  output dropped is read again (a beat is dropped at most once, because its
  second read always lands);
- the line buffer port is taken by a fill beat (in the cycle after it
  arrives), a merge, an install read or a landed install read;
- ``install_valid_o`` is held by a low ``install_ready_i``;
- the entry's install op is in the tag pipeline, or its install reads have
  not all been asked for by the data array;
- ``commit_i`` names the entry (a merge, install or park).

The bound in cycles is therefore 224 plus the cycles of those kinds, which
the environment must keep bounded: the response queues, the tag pipeline and
the data array each take what the MSHR offers within a bounded time. With
``rsp_ready_i`` high, the tag pipeline taking installs at once and the data
array reading promptly, an entry without competition retires a few cycles
after the last of its own response beats or install reads.

``retire_bound_a`` checks the bound with a counter per entry in every
testbench, and the ``mshr_retire`` proof checks the same counter.

Flush marks
~~~~~~~~~~~

A flush marks every allocating entry that is still open, whose install op
the tag pipeline has not taken, and that matches ``flush_sel_i`` in the cycle
``flush_mark_i`` is asserted. An allocation that ``commit_i`` carries in that
cycle is a candidate as well, because its tag is already in the set as
fill-pending and the sweep would pass it by. An entry whose install op was
taken by the end of the mark cycle is not marked. The first sweep step is
offered two cycles after the mark, and the tag pipeline issues a taken
install ahead of every maintenance op of its set offered later, so the
install commits ahead of the sweep step of its set and the sweep finds the
line in the tag array.

=========  ===============================================================
Selector   Entry selected
=========  ===============================================================
PARTID     the requester's partition equals ``part``
RANGE      ``base <= line`` and ``line - base < lines`` (34-bit line addresses)
WAY        bit ``way`` of ``ways`` is set, for the way the entry will fill
=========  ===============================================================

The flush operation does not change what is marked, and no-allocate entries
are never marked. A mark clears when its entry retires.

The candidates are compared one per cycle in ``slc_mshr_mark``. The selector
is registered in the mark cycle with the range end (``base + lines``, 35
bits), and one shared pair of magnitude compares reads the place of each
candidate from the mark place array. The result is registered, so
``mshr_marked_o`` shows a mark one cycle after its compare. A flush takes far
longer than the compare, so the flush engine sees no difference at
``mshr_marked_o != 0``. It cannot finish while a mark is still to come,
because every mark shows within 50 cycles and the sweep alone takes 1,024,
so ``slc_maint`` needs no change for the registered marks.

The one place where the flush engine reads a single mark early is the install
commit of a marked entry, which pushes a revisit of its set. To keep that
exact, the entry of the install request (``install_o.mshr``) is compared
ahead of the scan while it is a candidate not yet compared. A candidate's
install is taken after the mark cycle, when the entry is the request, so its
mark shows two cycles after that handshake at the latest.

The compare obeys these rules, which the testbench checks:

- A mark never shows for an entry that the selector does not choose.
- Every mark shows within ``2 * MSHRS + 2`` cycles (50) of the mark cycle,
  because the scan starts in the next cycle and each candidate is read at
  most once ahead of it.
- At an install commit the mark of that entry is exact.
- ``flush_mark_i`` is not asserted again within those 50 cycles. The flush
  engine asserts it once per flush, and the sweep alone takes 1,024 cycles.
- An install commits at least two cycles after its handshake. The tag
  pipeline takes five (T1 to T4 and the commit register).

Timing relations the slice relies on
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- ``merge_ready_o``, ``inst_rd_ready_o``, ``install_valid_o`` and the index
  of ``install_o`` come from registers of their own, apart from the equal
  ones that load the unit's logic. No input
  from the memory port reaches an output or a RAM address in its own cycle,
  because fill beats and ``fill_req_ready_i`` end in registers, and
  ``fill_req_valid_o`` has its own register.
- ``freed_o[i]`` comes straight from a register. It is asserted in the last
  cycle entry *i* is valid, one cycle after the entry became ready, and the
  entry is idle from that cycle on. A merge, install or park that
  ``commit_i`` names in the ready cycle holds the release. Other commits,
  walk and flush steps among them, carry entry 0 in that field and do not
  hold it.
- The tag pipeline decides the op that commits in the release cycle without
  seeing the pulse. Only two such commits can name the entry. A park is woken
  by the pulse in the same cycle. A read merge into a no-allocate entry is
  taken, and the entry then stays valid but closed, serves that target and
  pulses ``freed_o`` again when it retires. The tag pipeline must not add the
  entry to its free vector for a pulse in the cycle of such a read merge.
  ``commit_rule_a`` checks that no other commit names a released entry, and
  ``alloc_free_a`` that an allocation takes an idle entry.
- The tag pipeline must treat a pulse seen while the op is in T2 to T4 as a
  CAM miss.

Write-back entries
------------------

An entry holds the line, the kind (dirty victim or write-around), the beats
received, and the progress of its send, B response and forwards. The line
buffer is a 32 x 292 bit RAM with data, strobes and poison per beat.

#. **Allocate.** ``commit_i.victim`` allocates ``commit_i.wb`` for
   ``victim_line``. ``OUT_WR_AROUND`` allocates it for ``commit_i.line``.
#. **Fill the buffer.** The data array queue delivers both beats on ``wr_*``
   in commit order. A victim beat has every strobe set and carries the poison
   of the array. A write-around beat carries the write's strobes and poison,
   and a beat outside the write's mask arrives with no strobes.
#. **Send.** Entries whose line is complete are sent in completion order,
   beat 0 then beat 1, with strobes and poison on ``wb_o``.
#. **B response.** ``wb_ack_i`` marks the entry acked. SLVERR or DECERR
   raises an ``ERR_WB_RESP`` event with the line address two cycles later,
   because the only copy of the line is lost.
#. **Free.** The entry frees seven cycles after its B response at the
   earliest, and only once no forward can be left for it (Forward
   generations, below). ``freed_o`` pulses from a register in the last
   valid cycle, and a commit in the next cycle can allocate the entry again.
   The tag pipeline decides which op a released entry is kept for.

``wb_busy_o[i]`` is high from the cycle after the allocating commit until the
cycle of the B response, for victims, flush write-backs and write-arounds
alike. The flush engine uses it to wait for write-backs that left the cache
while a flush was running (Maintenance, Flush engine).

The entry hits the CAM from allocation until it frees, so every op on its line
parks until then and the line is never read and written, or written twice, at
memory. ``lines_unique_a`` checks that no two valid entries hold one line.

Storage
~~~~~~~

Only what is compared or decided on every cycle stays in flops. Everything
else is placed in ``slc_ram_1r1w`` arrays mapped onto macros.

==================  ===========  ====================================================
State               Kept in      Read by
==================  ===========  ====================================================
line (CAM copy)     flops        the T1 lookup
entry state         flops        CAM, release
line buffer         32 x 292     sends and forwards, one read per cycle
line (send copy)    16 x 34      each send beat, read with its line buffer word
line (error copy)   16 x 34      the ``ERR_WB_RESP`` event
send queue          16 x 4       entries in completion order
forward queue       8 x 16       committed forwards
memory beat         flops        ``wb_o``
forward flags       flops        release, two per entry
==================  ===========  ====================================================

The CAM copy keeps only the line bits above the low ``SLICE_BITS`` (31 bits in
slc8, 33 in slc2). Every line held here maps to this slice, and the slice hash
gives the low bits from the others, so the shorter compare hits the same
entries.

The two queues (``slc_wb_queue``) read their head word again in every cycle
that they hold an entry, because a word is valid only in the cycle after its
read. An entry pushed into an empty forward queue therefore reaches the head
one cycle after the push. The send queue keeps a register copy of such an
entry, so the entry is at its head in the next cycle.

Every output comes from a register, apart from the data and response code of
a forwarded beat, which come from the line buffer word through one gate, and
the line of the error event, which comes from the error copy. The whole of
``wb_o``, its line included, comes from the memory beat register.

``cam_o`` answers a lookup in the next cycle, from registers, as the MSHR CAM
does (CAM, above). The answer leaves out an entry whose ``freed_o`` is high
in the lookup cycle and does not show a commit of that cycle.

Read port
~~~~~~~~~

The line buffer has one read port. Sends and forwards alternate when both
wait.

- The read address comes from registers only. ``wb_ready_i`` arrives late
  from the memory port, so it must not reach the line buffer address. A send
  beat is therefore read whenever one waits, before the memory beat register
  is known to have room, and its word and line land in that register in the
  next cycle if it is empty or being taken.
- A word that finds the register still held is dropped, and so is the beat
  read in that same cycle, because it would land out of order. Reading
  starts again at the dropped beat. A dropped beat 0 of the send queue head
  is read from the head again. Any other dropped beat goes to a retry
  register with its entry and beat, because its entry has already left the
  send queue, and the retry register goes ahead of the queue until beat 1 of
  that entry is read.
- No send beat is read in a cycle in which a word arrives at a register that
  was held in the previous cycle, because that word is likely dropped and
  the read would take the port from a forward for nothing.
- A forwarded beat is shown on ``rsp_o`` in the cycle after its read. A beat
  that ``slc_slice_rsp`` does not take is read again before the next one, so
  ``rsp_valid_o`` can drop for a cycle when a send has the port.

With empty queues and a free port, the first beat of a forward is on
``rsp_o`` three cycles after its commit, and beat 0 of a line is on ``wb_o``
three cycles after the ``wr_*`` beat that completes the line. With
``wb_ready_i`` high and no forward waiting, the beats of lines that complete
back to back leave one per cycle, across lines as well.

Forwarding
~~~~~~~~~~

``cam_o.full_line`` is set for a victim entry with both beats buffered and no
B response yet. ``OUT_RD_FORWARD`` queues the read in an 8-entry forward
queue. Forwarded beats follow the target rules of the MSHR: the beats of the
mask, critical beat first, SLVERR with the poison bits when a word is
poisoned, EXOKAY for an exclusive read, OKAY otherwise.

``full_line`` is withheld while the forward queue holds more than two reads,
so the up to five reads between a T1 lookup and ``commit_i`` always fit, and
from the B response on. A read that finds ``full_line`` low parks until the
entry frees. The delay between the B response and the release covers the
lookup-to-commit latency, so a forward decided on a lookup before the B
response still finds the line in the buffer.

Forward generations
~~~~~~~~~~~~~~~~~~~

An entry must not free while a forward still reads its line. Forwards finish
in commit order (the forward queue and the held beat are one FIFO), so we
track them in two generations instead of with a counter per entry:

- Each entry has one flag per generation, set when a forward to the entry
  commits in that generation. New forwards join the current generation.
- A shared count holds the open forwards of the older generation. While it
  is not zero, every forward that finishes belongs to the older generation
  and decrements it.
- When it is zero, the older generation's flags clear in every entry, the
  current generation becomes the older one, and the count takes every
  forward open after that cycle.
- ``freed_o[i]`` is asserted in cycle *c* exactly when, in cycle *c - 1*,
  entry *i* was valid, its B response came at least six cycles before,
  both its flags were clear, no forward to entry *i* committed and
  ``freed_o[i]`` was low. The pulse is thus at least seven cycles after the
  B response.
- A forward to entry *i* that commits in the pulse cycle was decided before
  the tag pipeline saw the pulse. The entry then stays valid, and it is
  released again once that forward's generation closes. The tag pipeline
  must not add the entry to its free vector for that pulse.

The limit of the sharing is that an entry frees when its generations close,
not when its own last forward finishes. It can wait for the forwards of
other entries that committed in the same two generations, at most
``FwdDepth + 1`` open forwards (nine) each. A stream of forwards to other
entries cannot hold it longer, because a generation takes no forward after
it becomes the older one. The hazard is a forward that finishes while its
entry holds no flag, for example if forwards finished out of commit order
or the count lost one. ``forwards_flagged_a`` guards it: a counter per entry,
kept for simulation only, must be zero wherever both flags are clear.
``older_left_a`` checks that the count never exceeds the open forwards, and
``forwards_clear_a`` that two cycles with no forward open or committing clear
every flag. Its area is given in Synthesis, Slice area budget.

Verification notes
------------------

- The MSHR unit testbench runs the MSHR against a line-level model with random
  merges, error fills (with and without merged writes), fill beats in either
  order, merges before and after the fill, and beat masks. About one cycle in
  a hundred also raises ``flush_mark_i`` with a random selector (at most one
  per 50 cycles). The marks are compared every cycle with the entries the
  model selects, exactly from 50 cycles after the mark, and exactly at every
  install commit. It fails if any of these cases is not reached, marks at an
  install commit during the compare and a read merge in the release cycle
  included.
- Both unit testbenches keep their own free vector as the tag pipeline does
  and allocate only from it. An entry released in cycle *c* is free from
  *c + 1*, and is taken then in about half the cases. Both fail unless an
  entry was allocated in the cycle after its release. Both compare ``cam_o``
  with the model's answer to the previous cycle's lookup, and fail if any
  output changes between the clock edge and the inputs of its cycle.
- The MSHR testbench checks ``merge_ready_o`` and ``inst_rd_ready_o`` every
  cycle against the port order above, and the install read data against the
  cycle in which the read took the port. It fails unless an install read
  landed behind a merge and, outside the fill trains, a landed read waited
  for a fill beat. It checks the install ``dirty`` bit against the entry
  before the commit of the handshake cycle. A second run (``mshr_fill_trains``)
  holds the fill beats back and delivers them in trains every 64 cycles, with
  merges and install reads offered nine cycles in ten. It fails unless a
  train of four beats, a merge and an install read held off by a fill beat,
  an install read arriving with a merge, and a cycle with a fill beat, a
  merge and an install read all waiting were reached.
- The write-back testbench covers victims, write-arounds with strobes,
  forwards committed four cycles after their lookup (some after the B
  response), B errors and poison. One forward in ten is held 2 to 12 cycles
  more, as in T3 or T4, and no other read is looked up meanwhile. A held
  forward whose entry is released is dropped, as the tag pipeline parks it,
  or committed in the release cycle in half the cases. It compares
  ``wb_busy_o`` and ``freed_o`` with the model every cycle, the release by
  the rule of the forward generations, and checks the line of every
  ``ERR_WB_RESP`` event. A stress run with a slow response side checks that
  committed forwards always fit the forward queue. Every run fails unless a
  send beat was dropped at the memory beat register, a forwarded beat was
  read again and a forward committed in the release cycle of its entry.
- ``mshr_wb_forward_shared`` looks up only three lines, forwards every read
  that finds the full line and lets the response side take 30% of beats. It
  fails unless a forward finished while a younger one to its entry was open,
  a forward committed to an entry in the cycle a forward of that entry
  finished, an entry held flags in both generations, and an entry freed
  later than the cycle after its own last forward.
- ``mshr_wb_ready_patterns`` drives ``wb_ready_i`` with each of the 32
  patterns of period five in turn, 150 cycles each. It first sends 12 lines
  that complete back to back with ``wb_ready_i`` high and fails unless
  their 24 beats leave in consecutive cycles. It fails unless a word was
  dropped with a read behind it, a dropped beat came from the retry
  register, a dropped beat 0 stayed at the send queue head, a beat 1 from
  the queue was dropped, and a discarded word arrived.
- The MSHR asserts that no two open entries hold one line, that merges owed
  never underflow or overflow, and the retirement bound. The rules that it
  checks on its inputs (an allocation takes a free entry and a line that no
  open entry holds, fills, merges and install reads arrive only where they
  are expected, and so on) are the assumptions of the proofs.
- The MSHR testbench fails unless a response beat was dropped at the output
  register and read again.

Proofs
~~~~~~

Two SymbiYosys jobs prove MSHR properties on ``slc_mshr`` at a small size
(``bash dv/formal/prove.sh 'mshr_*'``). Every input is free apart from the
input rules above, which are written as assumptions in the RTL under
``FORMAL``, next to the assertions that check them in simulation. The read
word of a RAM is free in every cycle that the read contract leaves undefined.

The allocation index is free as well, but it must be in a free vector that
the proofs build from ``freed_o`` as the tag pipeline does: an entry is
added in the cycle after its pulse unless a read merge committed into it in
the pulse cycle, and removed by its allocation. Both jobs prove that this
vector never holds a valid entry, so an allocation never takes one.

==================  ======================  ==================================
Job                 Size                    Property and engine
==================  ======================  ==================================
``mshr_unique``     4 entries, 2 targets    No two open entries hold one line,
                                            and no allocation takes a valid
                                            entry. k-induction (smtbmc,
                                            yices), depth 4
``mshr_retire``     2 entries, 2 targets    The retirement bound above, with
                                            its counted cycles. abc pdr
==================  ======================  ==================================

Uniqueness is stated for open entries, the ones the CAM matches. A closed
entry that still answers targets or waits for its install reads can share
its line with a newer entry, for example when the line is dropped or evicted
soon after the install, or when a no-allocate entry takes a read merge in its
release cycle. This is harmless because only open entries take merges and the
newer entry fetches the line again.

The write-back buffer asserts line uniqueness, queue room, the protocol of
``wr_*`` and ``wb_ack_i``, and that beat 1 of a line reaches the memory beat
register right after its beat 0.
