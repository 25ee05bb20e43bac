Crossbar and memory ports
=========================

Crossbar
--------

``slc_xbar`` connects the request ports to the slices with four independent
channels: read requests, write beats, read responses and write acks. Every
channel crosses the die through two register stages, because ports and slices
sit about 2 mm apart. The same RTL serves slc8 (4 ports, 8 slices) and slc2
(2 ports, 2 slices) through ``NUM_PORTS`` and ``NUM_SLICES``.

``slc_xbar`` only wraps two halves that share no signal, so that each can be
checked and laid out on its own at full width:

================  ======================================================
Module            Channels
================  ======================================================
``slc_xbar_req``  read requests and write beats, with their credits
``slc_xbar_rsp``  read responses and write acks
================  ======================================================

Each half takes the crossbar's reset input and holds its own reset stage, so
the wrapper has no flop. Every output leaves a flop with nothing after it, and
no input reaches an output in the same cycle. A ready that is also used
inside is kept in two flops, one for the port and one for the logic, so the
port does not carry the load of the selects. The wire stages never stall, so
their payload registers load every cycle and have no enable.

Where a receiver arbitrates, it sits at the near end of its wire and takes a
transfer straight into the arbiter. A transfer that wins goes into the first
wire stage in the same cycle. Only a transfer that loses is written into a
landing entry of its source, and the source's ``ready`` is the registered
state of that entry. A landing therefore adds no cycle to a transfer that
wins at once and costs no bandwidth, because the source would have waited for
the same grant with its own valid held.

Request channels
~~~~~~~~~~~~~~~~

The request side is arbitrated at the port end, before the wire stages. Each
slice has one round-robin arbiter per request channel over the ports, so at
most one read request and one write beat per slice enter the stages each
cycle.

Read requests reach the arbiters through a read queue of four entries per
port (``slc_xbar_read_queue``). The port gets ``ready`` while its queue has a
free entry. The ``ready`` is a flop loaded from the count of the next cycle,
which can only reach four in a cycle with no take, so the takes enter that
logic last. The queue
offers two candidates each cycle, its oldest entry and the entry behind it.
The second is offered only when it addresses a different slice from the
oldest, so two requests of one port to one slice are never reordered and an
arbiter never sees two candidates of one port. Either candidate or both can
be taken in a cycle, and the entries behind them move up. An empty queue
passes the arriving request to the arbiters as its oldest entry, and a queue
of one offers the arriving request as its second candidate. A request that
wins at once is therefore taken in its handshake cycle, and only a request
that has to wait is written into the queue. At each slice arbiter the heads
of the queues go ahead of second candidates, so a second candidate takes only
a cycle that no head can use and a head never waits for one.

Write beats land in one entry per port. A beat taken from the port goes to
the arbiter of the slice it addresses, or is accepted at once when that slice
is locked to its port (see below), and lands if neither happens. While the
entry is full, ``port_wr_ready_o`` is low and the landed beat competes in
every cycle in place of the port.

We hold one credit counter per (port, slice) and channel at the port end:

- ``RD_CREDITS`` (8) for read requests. The slice pulses ``rd_credit_o[port]``
  when it removes a request of that port from its input FIFO.
- ``WR_CREDITS`` (4) for write line ops. The slice pulses ``wr_credit_o[port]``
  when it frees the write data buffer line. Only the first beat of an op takes
  a credit.

A read candidate, or the first beat of a write op, is eligible only while its
counter is non-zero, and it takes a credit when its arbiter takes it. A port's
requests to other slices can wait behind its requests to a slice that has no
credit. The counters are reset to their full value and asserted never to go
below zero or above that value. A credit pulse also crosses two stages, so it
is usable from the third cycle after the pulse.

Once a write op has its first beat accepted, the slice is locked to that port
until the beat marked ``last``. The lock is granted without a credit and
without arbitration, so beats of two ops never interleave at a slice. The port
must present the next beat of an op in the cycle after the crossbar accepts
the previous one, which is asserted. The landing entry is empty in that
cycle, so a locked beat never lands.

Response channels
~~~~~~~~~~~~~~~~~

Each slice keeps one read response queue and one write ack queue per port.
For every port and channel a round-robin arbiter over the slices takes one
beat per cycle and sends it through the two stages. The port always accepts,
since its read return slot or write slot was reserved before the request
left, so the response channels carry no credits. The arbiter advances per
beat, and a slice that has nothing for one port never holds up beats for
another.

The arbiters sit at the slice end of the wires, and every (slice, port) pair
has a landing entry per channel (``slc_xbar_merge``). A beat taken at the
slice boundary either wins at once or lands, and ``slice_rsp_ready_o`` and
``slice_ack_ready_o`` come from flops that say the entry is empty. Every
entry, on this side and for the write beats, reloads in every cycle from the
same select that feeds its source into the arbiter, so it needs no load
enable and the arbiter's result reaches none. That select is an and-or of the
entry's valid flop and its ready flop, which are complements outside reset.
A port still takes a beat in every cycle in which any beat for it is waiting.

Latency and fairness
~~~~~~~~~~~~~~~~~~~~

Cycles are counted from the handshake at the sending side (cycle 0).

===============================  ========================================
Transfer                         Seen at the receiving side
===============================  ========================================
read request, port to slice      ``slice_rd_valid_o`` in cycle 2
write beat, port to slice        ``slice_wr_valid_o`` in cycle 2
read response, slice to port     ``port_rsp_valid_o`` in cycle 2
write ack, slice to port         ``port_ack_valid_o`` in cycle 2
credit pulse, slice to port      usable by a request in cycle 3
===============================  ========================================

The figures hold for a transfer that wins in its handshake cycle. A read
request that waits in its read queue, or a beat that lands, reaches the other
side two cycles after its arbiter takes it.

In the read-hit budget the port issues in cycle 1, the request passes the
empty read queue, and the slice sees it in cycle 3 and takes it into T0 in
cycle 4. A response beat handed over in cycle 11 reaches the port in cycle 13,
in time for the R bypass in cycle 14.
The first R beat is then seen in cycle 15. The data unit's bank access stage
(Data array, Pipeline) adds the cycle that takes the budget from 14 to 15.

The bounds below hold as long as a request holds a credit. A landed transfer
counts its wait from the cycle in which the crossbar took it from its source:

- a read request at the head of its port's read queue waits for at most
  ``NUM_PORTS - 1`` requests of other ports at its slice,
- a write op waits for at most ``NUM_PORTS - 1`` op starts of other ports,
  plus the remaining beat of the op that holds the lock,
- a response beat or ack waits for at most ``NUM_SLICES - 1`` beats of other
  slices at its port.

A source sees its next transfer taken only after its landed one has left.
Counted from the cycle in which a slice first presents a beat, a response
beat or ack can therefore wait for up to ``2 x (NUM_SLICES - 1)`` beats of
other slices, and a write op start for twice its bound in the same way.

Order is kept per (port, slice) on every channel. Nothing is ordered across
slices.

Head-of-line blocking
~~~~~~~~~~~~~~~~~~~~~

The port splits at most one line op per cycle and hands the crossbar one read
request per cycle. If the crossbar took only the request at the head of the
port, a head that lost the arbiter of its slice would hold up every request
behind it, and the lost cycle would never be made up. Streams of one-beat ops
feel this most, and in the slc8 offset sweep (64 B reads that start 32 B into
a line, so two one-beat ops per read) this loss alone kept the design below
the 115 B per cycle required.

The read queue makes up the loss. A request that loses waits in the queue
while the port goes on handing over one request per cycle, and the queue
later sends two requests to two slices in one cycle. We measured the
crossbar alone with ideal slices in the offset sweep (``xbar_sweep``,
``make test VARIANT=slc8 TESTS='@(xbar_sweep)'``):

=======================================  ===============
Per port and cycle                       slc8, seed 11
=======================================  ===============
requests taken                           1.000
head and second entry taken together     0.083 to 0.115
head lost its slice arbiter              0.103 to 0.125
head waiting for a credit                0
port refused by a full queue             0
port issue queue empty                   0
=======================================  ===============

The four ports move 128.0 B per cycle from the crossbar alone, and the whole
design reaches 127.9 B per cycle in ``perf_read_bw_offset``
(``make test VARIANT=slc8 SEED=11``). Where the R channel is the limit, the
queue costs a few beats. ``top_hit_bandwidth`` (128 B reads over line pairs,
same make target) reaches 127.9 B per cycle, with ports 2 and 3 at 31.9, and
we have not traced the cause.

The queue leaves the arbiters independent. A take is the OR of one port's
grants over the slices and steers only that port's queue, so no grant of one
slice reaches the arbiter of another in the same cycle. The longest path runs
from the queue's count flop through the candidate select, a 3-bit slice
compare, the credit gate, the choice between heads and second candidates and
the four-input arbiter to the shift select of the queue entries and the next
``ready``.

Size and timing
~~~~~~~~~~~~~~~

Every arbiter selects its winner's payload by an and-or over its one-hot
grant rather than a multiplexer on the grant index, and a read arbiter takes
both candidates of every port in the same and-or. In the wide channels this
select and the landing entries set the size of the block. We synthesized the
blocks with ``make pnr-check`` (slc8 with ``PNR_BLOCKS='xbar_req xbar_rsp'``,
slc2 with ``PNR_BLOCKS=xbar``), which times them against the port budgets at
the slow corner before placement:

==================  ========  =============
Block               Cells     Worst slack
==================  ========  =============
``slc_xbar_req``    33,914    +43.0 ps
``slc_xbar_rsp``    32,729    +43.0 ps
``slc_xbar`` slc2   14,853    +43.0 ps
==================  ========  =============

No input reaches an output within the cycle in any of them.

Reset
~~~~~

Every ``ready`` output is low in reset and in the first cycle after it, so a
transfer presented in that cycle is taken one cycle later. Stage valids,
landing entry valids, read queue counts, locks and arbiter pointers are
reset, and credit counters return to their full value. The payload flops are
not reset.

Memory ports
------------

One ``slc_mem`` serves each memory port: slices 0-3 on port 0 and 4-7 on
port 1 in slc8, and both slices on the single port in slc2. Fills and
write-backs have separate paths, so reads and writes proceed independently.
Each path moves one memory beat per cycle.

Every output of ``slc_mem`` is a flop that drives its port and nothing
else, because a flop that also feeds logic inside the block needs an output
buffer that the port budget does not leave room for. The fill beat and the
write-back ack have one register per slice. A valid or ready that the block
also uses inside is kept twice, one copy for the port and one for the logic,
and the readies to the slices are loaded from the queue counts of the next
cycle. None of this changes a cycle count below.

IDs
~~~

IDs are taken straight from the entry that owns the transfer, so they can
never run out and no free list is kept. Each MSHR has at most one fill and
each write-back entry at most one write outstanding, so no two outstanding
transfers share an ID.

=========  ===============================================  ======  ======
ID         Fields, most significant first                   slc8    slc2
=========  ===============================================  ======  ======
ARID       critical beat, slice within the port, MSHR       8 bits  7 bits
AWID       slice within the port, write-back entry          6 bits  5 bits
=========  ===============================================  ======  ======

Unused upper ID bits are zero. The critical beat rides in ARID, so R beats are
placed without a table lookup. Memory may return fills and B responses in any
order across IDs, and R beats of different IDs may interleave. Beats of one ID
must arrive in order.

Bursts
~~~~~~

============  ====================  ====================
Field         slc8 (256 bit)        slc2 (128 bit)
============  ====================  ====================
ARLEN         1                     3
ARSIZE        5 (32 B)              4 (16 B)
ARBURST       WRAP                  WRAP
ARADDR        line + 32 x crit      line + 32 x crit
AWLEN         1                     3
AWSIZE        5                     4
AWBURST       INCR                  INCR
AWADDR        line aligned          line aligned
============  ====================  ====================

In ARADDR, crit is the critical beat of the read that allocated the MSHR, and
0 for a fill that a write miss started.

The slice sends every write-back as both 32 B beats, beat 0 first, with byte
strobes and one poison bit per 64-bit word. WSTRB carries the strobes as they
are (full-line or strobed writes) and WUSER the poison bits. RUSER returns
the poison bits of each lane with the fill. In slc2 each 32 B slice beat is
two memory beats, lower half first.

Fill path
~~~~~~~~~

Each slice has a two-entry fill request queue. A round-robin arbiter over the
queue heads loads the AR register, one AR per cycle. RREADY is held high from
the second cycle after reset. R beats are registered at the port, counted per
{slice, MSHR} to find their place in the line, and sent to the slice as
``fill_beat_t`` with ``last`` on the final beat. In slc2 the lower half of a
slice beat waits in a 64 x 132 bit 1R1W RAM indexed by {slice, MSHR} until
its upper half arrives, which allows interleaving across IDs.

RRESP goes out with each beat in ``fill_beat_t.resp``. In slc2 the worse of
the two halves is reported, DECERR ahead of SLVERR ahead of OKAY.

Write-back path
~~~~~~~~~~~~~~~

Each slice has a beat queue of four beats (two lines) and a line queue of two
entries. A line enters AW arbitration only when its last beat is queued, so W
never waits for a slice once its burst has started. The round-robin winner
loads the AW register and its slice index goes into a four-entry W order
queue, so W bursts follow AW order. WVALID for a line is first raised at
least one cycle after its AWVALID. BREADY is held high from the second cycle
after reset, and BRESP goes back in ``wb_ack_t.resp``.

Latency
~~~~~~~

Cycles are counted from the handshake named in the first column (cycle 0).

=============================================  =========================
Event                                          Result
=============================================  =========================
fill request taken from the slice              ARVALID in cycle 2
R beat (slc8)                                  ``fill_valid_o`` in cycle 2
upper R half of a slice beat (slc2)            ``fill_valid_o`` in cycle 3
last write-back beat taken from the slice      AWVALID in cycle 2, first WVALID in cycle 3
B                                              ``wb_ack_valid_o`` in cycle 2
=============================================  =========================

Line order check
~~~~~~~~~~~~~~~~

The block never has a read and a write, or two writes, to one line
outstanding on a memory port, because AXI orders neither. ``slc_mem`` carries
a simulation checker of this rule (``slc_mem_order_check``, left out under
``SYNTHESIS``). It keeps the line of every outstanding ID, opened at the AR or
AW handshake and closed at the last R beat or at B. It also flags an ID that
is reused while outstanding and an R or B for an ID that is not outstanding.
The slices keep the rule, so a failure points at the tag pipeline or the
write-back unit.

Verification notes
------------------

- The unit testbenches (``xbar_random`` and ``mem_random``) run in both
  variants with random traffic, random backpressure and a reset in
  mid-traffic.
- ``xbar_sweep`` (slc8) replays the requests of the offset sweep into the
  crossbar with ideal slices and reports the table above. It checks no
  figure against a target.
- The crossbar test checks delivery exactly once and in order per
  (port, slice). It rebuilds every port's read queue from the handshakes and
  the slice arrivals, and checks that each read a slice receives was the
  oldest queued request of its port or the one behind it on another slice,
  that a port is refused if and only if its queue is full, that no slice
  stays idle while a candidate for it holds a credit, and that no second
  candidate is taken while a head for the same slice holds a credit. A phase
  of reads in every cycle makes the queues drain two at a time, and the test
  fails if no queue ever took two requests, passed its head or filled.
- For the write beats, responses and acks the test derives each transfer's
  grant cycle from its arrival. It checks that the source's ``ready`` in the
  cycle after a grant cycle is high exactly when nothing taken by then is
  left over, that no arbiter stays idle while a transfer for it waits (with a
  credit, for an op start), and that no landed transfer waits longer than
  the bounds above. A phase gives every source a random rate of its own, and
  the test fails if any landing entry never held a transfer. The modules
  also carry a cover point for every landing entry.
- It also checks the write lock, slice FIFO occupancy against the credits,
  the credit latency above, and that every port takes a response beat per
  cycle when all response queues are full.
- The memory port test runs an AXI memory model with random latency,
  reordering and R interleaving across IDs, backpressure on AR, AW and W, and
  injected SLVERR and DECERR on R beats and B. Fill data, poison, beat order
  and response codes are checked against a reference image written in
  write-back issue order.
