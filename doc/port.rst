Request port
============

``slc_port`` is the AXI4 slave in front of the crossbar. It cuts every burst
into line ops, reserves the place for each answer before the op leaves, and
puts R and B back into AXI order. One RTL serves both variants through
``DATA_W`` (256 in slc8, 128 in slc2). Inside the block every line op moves
32 B beats, so the width only changes how R beats are cut and W beats placed.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``slc_port``
     - read and write paths, master protocol checks
   * - ``slc_port_split``
     - cuts the next line op off a burst cursor (combinational)
   * - ``slc_port_rd``
     - AR cursor, read slot reservation, issue queue to the crossbar
   * - ``slc_port_rob``
     - read return buffer, per-ID order lists, R beat drain
   * - ``slc_port_wr``
     - AW cursor, W assembly into the line buffer, line op send
   * - ``slc_port_bresp``
     - write burst table, write slots, B channel
   * - ``slc_port_reg_slice``
     - two-entry register slice on AW and read issue queue
   * - ``slc_port_pkg``
     - WRAP container, hint and exclusive decoding

.. list-table::
   :header-rows: 1

   * - Resource
     - Size
     - Held from, until
   * - Read return slots (1R1W RAM, 2 x 262 bits per slot)
     - 48 (``RB_SLOTS``)
     - line op split, last R beat of the op read out
   * - Write slots
     - 32 (``WR_SLOTS``)
     - first beat of the op read from the line buffer, ack received
   * - Write line buffer (1R1W RAM, 2 x 292 bits per line)
     - 8 lines
     - first W beat of the op, last beat of the op loaded into the output
       register
   * - AW register slice
     - 2 bursts
     - AW handshake, split of the first op
   * - Read issue queue
     - 2 line ops
     - split, taken by the crossbar
   * - Write burst table
     - 16 bursts
     - split of the first op, B handshake
   * - R output queue
     - 4 beats
     -

Burst split
-----------

An AR is accepted only when the read cursor is empty, and the first line op is
cut from the channel in the handshake cycle. An AW goes into a register slice
first, and its first op is cut from the slice output once the write cursor is
empty. Later ops of a burst come from the cursor, one per cycle. We cut ops as
follows:

- INCR: one op per line, in address order. The first transfer may be
  unaligned.
- WRAP: one op per line, in wrap order starting at the line of the first
  transfer. When the container is larger than a line and the first transfer
  is not line aligned, the first line is visited twice, once at the start and
  once at the end.
- WRAP with a container of at most 64 B: one read op for the whole burst.
  A write burst is cut where the address wraps back to the container base,
  which gives two ops on one line. The two ops never share a byte.
- FIXED: one op per transfer.

A read op asks for the 32 B beats its transfers touch (``beat_mask``) and names
the beat of its first transfer as critical. A write op names the beats that
carry at least one strobe. A write op with no strobe at all is still sent,
with the beat of its first transfer and all strobes low, so that the slice
acknowledges it. The slice is ``slice_hash(line, SLICE_BITS)``.

AxUSER[3:0] is the partition and AxUSER[5:4] the hint. Hint 3 is sent as
normal (0). AxCACHE, AxPROT, AxQOS and AxREGION are ignored.

Reads
-----

A read op is split only with a free return slot, and the slot goes out in
``rd_req_o.slot``. Split ops wait in a two-entry issue queue built as a
register slice. Its head is the register that drives ``rd_req_o``, and an op
split into an empty queue is loaded straight into it, so the queue adds no
cycle and the crossbar sees only flops. Responses are written into the return
buffer as they arrive, in any order, so the crossbar never waits on RREADY.

Each ID keeps its ops in a list in split order. Only the oldest op of an ID
can start draining, and it starts once its critical beat is buffered or
arriving. The drain then stays with that op until its last R beat, so IDs
interleave only at line op boundaries. Among the ops whose critical beat is
buffered, a round-robin arbiter picks one. An op whose critical beat is
arriving starts straight from the response when no buffered op is waiting,
and otherwise joins the arbiter in the next cycle. The arbiter therefore sees
registered state only, which keeps its 48 requests off the path from the
crossbar. A beat that the drain needs in the cycle it
arrives goes straight to the R queue and is written to the buffer as well,
because a narrow or wrapping op can need the same 32 B beat again.

An R beat carries the whole 32 B beat (slc8) or the 16 B half that holds the
transfer (slc2). Bytes outside the transfer's lanes are not defined. RUSER
carries the poison bits of the lanes on the bus. RRESP is the code the slice
returned for that 32 B beat. In slc2 the clean half of a poisoned 32 B beat
therefore also leaves with SLVERR, and RUSER zero.

Writes
------

The AW channel has a full register slice at the port. The AW inputs carry 30%
of the period as input delay, which leaves too little of the cycle for the
split behind them. The register slice has two entries, so AWREADY comes from
a flop and back-to-back AW transfers still go through at one per cycle. The
burst length, wrap container, hint and exclusive check are decoded in front of
it, and the write split works only from flops. The register slice costs one
cycle from AW to the first write op. Writes have no latency target.

WREADY stays low until the AW of the burst has been split, so W data may come
before, with or after its address. W beats are merged into a 32 B staging
register and written to the line buffer when the op moves on to its other
beat or ends. Each 64-bit word is marked poisoned when a transfer writes any
byte of it with its WUSER bit set. An op enters the send queue only with all
its data in the buffer.

The beats of an op are presented on consecutive cycles, beat 0 first, from
an output register that drives ``wr_o``. A send stage reads the next beat
from the line buffer while the output register holds the current one, so the
second beat of an op is always ready behind the first and a new op follows
without a gap. A beat that cannot move into the output register is read
again in the next cycle, so the send stage holds no data. The output
register costs one cycle from AW to the first write op.

B is returned for the oldest burst in the table once it has emitted all its
ops and every op has been acked. The table counts an emitted op one cycle
after the split, to keep the split off the table update. No ack can
arrive that early. This is AW order across all IDs, which is
stricter than AXI needs. BRESP is the worst ack code of the burst, with the
order DECERR, SLVERR, OKAY, EXOKAY. An exclusive burst starts at EXOKAY, so one
OKAY ack makes it OKAY, and a normal burst starts at OKAY.

Exclusive access
----------------

A burst with AxLOCK set is sent with ``excl`` only when it is INCR or WRAP,
its total size ((AxLEN + 1) x 2^AxSIZE) is a power of two of at most 64 B,
its length is at most 16 and its address is aligned to the total size. Such a
burst is exactly one line op. Any other exclusive burst is sent as a normal
one and answered OKAY (or with an error code). The port keeps no reservation.
The slice answers EXOKAY or OKAY.

Latency and throughput
----------------------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - AR handshake to the line op on ``rd_req_valid_o``
     - 1
   * - Response beat at the port to its R beat, drain idle
     - 1
   * - Response beat to R beat through the buffer
     - 2 or more
   * - AW handshake to WREADY for that burst
     - 2
   * - AW handshake to the first beat of its op on ``wr_valid_o``, aligned
       64 B write with its W beats waiting and the crossbar ready
     - 6 in slc8 and 8 in slc2, of which 1 is the AW register slice and 1
       the write output register

Every output towards the crossbar leaves a flop with no logic behind it. The
boundary check of the synthesized port (``make pnr-check VARIANT=slc8
PNR_BLOCKS=port``, and the same for slc2) finds no input that reaches an
output within the cycle, and a worst setup slack at WC of +51.2 ps in slc8
(``wr_valid_o``) and +57.2 ps in slc2 (``rd_req_valid_o``).

R runs at one beat per cycle when data is buffered, across op and ID
boundaries. The split runs at one op per cycle, so 64 B bursts on a 256-bit
port need one AR per cycle, and 48 slots cover about 48 cycles of response
latency at full rate.

Reset and enable
----------------

``rst_ni`` comes from the port's first reset stage, and the port holds its
own leaf stage, which releases one cycle later. ``enable_i`` is registered
under that leaf, and AWREADY, WREADY and ARREADY are gated by the register,
so they are low while the leaf is low even if ``enable_i`` is already high.
With ``enable_i`` high a request can therefore be taken two cycles after
``rst_ni`` rises at the earliest. AWREADY is gated in front of the register
slice, so no AW is taken into the slice while the slices initialize.
Every control register is reset. The RAMs and payload registers are not.

Checks
------

The port asserts that the master holds every valid and payload until ready,
that bursts are legal (size up to the bus width, WRAP length 2, 4, 8 or 16
with an aligned address, FIXED length up to 16, INCR inside 4 KB), that WLAST
matches the burst length and that no strobe lies outside the transfer's lanes.
On its own side it asserts stable R, B and crossbar outputs, that responses
and acks name a busy slot of this port, that no response beat comes twice or
outside the op's mask, that ``last`` marks the final beat of the mask, and that
the slot counters match the busy slots, and that the second beat of a write op
waits in the send stage while its first beat is on ``wr_o``. The AW register
slice asserts a stable output while it is held, and that its second entry
fills only behind a held output and moves to the output in the next cycle.

Unit testbench
--------------

``tb_slc_port`` drives random legal bursts (INCR up to 256 beats, WRAP, FIXED,
every size, narrow, unaligned, exclusive within and outside the rules) with W
often ahead of AW. A crossbar model accepts line ops with random ready,
answers them out of order with random delays, one beat per cycle, and injects
poison, SLVERR and DECERR. Expected line ops, R data, RRESP, RUSER, RLAST,
BRESP and the final memory image come from a model of the AXI address rules
in the testbench. Results at seed 11:

.. list-table::
   :header-rows: 1

   * - Test
     - What it adds
     - slc8
     - slc2
   * - ``port_random``
     - 3,000 bursts, ready and valid at 60 to 70%
     - pass
     - pass
   * - ``port_same_id``
     - most bursts on ID 0
     - pass
     - pass
   * - ``port_backpressure``
     - every ready at 25%
     - pass
     - pass
   * - ``port_reset``
     - reset with several hundred bursts queued or in flight, then traffic
       from the first cycle out of reset
     - pass
     - pass
   * - ``port_reset_access``
     - eight resets in mid-traffic, each released with AR, AW and a first W
       beat presented in the same cycle, which must be refused at exactly two
       edges (W at two or more) and then served
     - pass
     - pass
   * - ``port_latency``
     - single WRAP reads, crossbar and slice modeled as 10 cycles, then
       single aligned 64 B writes with W ahead of AW
     - 13 cycles AR to R, 6 cycles AW to the write op
     - 13 cycles AR to R, 8 cycles AW to the write op
   * - ``port_bandwidth``
     - aligned 64 B reads, no backpressure
     - 1.00 R beat per cycle
     - 1.00 R beat per cycle
   * - ``port_aw_rate``
     - single-transfer writes back to back, acks after one cycle
     - 1.00 AW per cycle
     - 1.00 AW per cycle

The bandwidth test has an ideal crossbar, so it shows only that the port
itself does not limit the read-hit target. The AW rate test shows that the AW
register slice takes a transfer in every cycle.
