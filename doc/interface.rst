Nucla-SLC interface specification
=================================

Nucla-SLC is a memory-side system-level cache. It sits between the coherent
interconnect and the memory controllers, so it holds no coherence state and is
non-inclusive. Requesters reach it through AXI4 slave ports, it reaches memory
through AXI4 master ports, and software programs it through APB4. Every access
is looked up. Allocation follows the hint that travels on AxUSER, and the
partition on AxUSER selects the ways a miss may fill.

This document gives what is seen at the ports and is written so that a
reference model can be built from it. The registers are described in
Registers. The slice's ordering and replay rules are in Slice ordering,
merging and replay, and the victim choice and trace details are in Tag
pipeline.

Variants
--------

We ship two configurations from one RTL. ``slc_top`` takes a ``VARIANT``
parameter and ``slc_top_slc8`` and ``slc_top_slc2`` are thin wrappers with the
final ports.

.. list-table::
   :header-rows: 1

   * - Item
     - slc8
     - slc2
   * - Capacity
     - 8 MiB, 8 slices of 1 MiB
     - 2 MiB, 2 slices of 1 MiB
   * - Slice organization
     - 1,024 sets, 16 ways, 64 B lines
     - same
   * - Request ports
     - 4 x AXI4 slave, 256-bit data
     - 2 x AXI4 slave, 128-bit data
   * - Memory ports
     - 2 x AXI4 master, 256-bit data
     - 1 x AXI4 master, 128-bit data
   * - Partitions
     - 16, way masks and line decay
     - 16, way masks only
   * - Tag entry
     - tag 21, stamp 2, valid, dirty, partition 4, SECDED 7 (36 bits)
     - tag 23, valid, dirty, partition 4, SECDED 7 (36 bits)

The requirements give the slc2 tag entry as 34 bits, but a 40-bit address with
two slices leaves a 23-bit tag, so both variants use 36-bit entries.

Ports
-----

One clock and one active-low asynchronous reset serve the whole block. All
other signals are synchronous to ``clk_i``. Request-port and memory-port
signals are packed arrays indexed by port number.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - block clock (600 MHz target)
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_aw*_i``, ``s_awready_o``
     - in, out
     - per AXI4
     - write address: id 6, addr 40, len 8, size 3, burst 2, lock 1,
       cache 4, prot 3, qos 4, region 4, user 6
   * - ``s_w*_i``, ``s_wready_o``
     - in, out
     - per AXI4
     - write data: data 256 (128), strb 32 (16), last, user 4 (2)
   * - ``s_b*_o``, ``s_bready_i``
     - out, in
     - per AXI4
     - write response: id 6, resp 2
   * - ``s_ar*_i``, ``s_arready_o``
     - in, out
     - per AXI4
     - read address, fields as for write address
   * - ``s_r*_o``, ``s_rready_i``
     - out, in
     - per AXI4
     - read data: id 6, data 256 (128), resp 2, last, user 4 (2)
   * - ``m_aw*_o``, ``m_awready_i``
     - out, in
     - per AXI4
     - memory write address: id 8, addr 40, len 8, size 3, burst 2
   * - ``m_w*_o``, ``m_wready_i``
     - out, in
     - per AXI4
     - memory write data: data 256 (128), strb 32 (16), last, user 4 (2)
   * - ``m_b*_i``, ``m_bready_o``
     - in, out
     - per AXI4
     - memory write response: id 8, resp 2
   * - ``m_ar*_o``, ``m_arready_i``
     - out, in
     - per AXI4
     - memory read address: id 8, addr 40, len 8, size 3, burst 2
   * - ``m_r*_i``, ``m_rready_o``
     - in, out
     - per AXI4
     - memory read data: id 8, data 256 (128), resp 2, last, user 4 (2)
   * - ``apb_p*``
     - in, out
     - APB4
     - psel, penable, pwrite, paddr 12, pwdata 32, pstrb 4, pprot 3,
       prdata 32, pready, pslverr
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, active high

The memory ports drive no lock, cache, prot, qos, region or user signals on
the address channels. Memory signals that AXI4 defines but the table omits are
not present.

USER signals
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - AxUSER partition
     - [3:0]
     - partition ID, 0 to 15
   * - AxUSER hint
     - [5:4]
     - 0 normal, 1 stash, 2 no-allocate, 3 reserved (treated as normal)
   * - WUSER, RUSER
     - one bit per 64-bit lane
     - bit i marks bytes 8i to 8i+7 of the data bus as poisoned

AxCACHE, AxPROT, AxQOS and AxREGION are accepted and ignored. The partition and
hint of a write come from AWUSER and those of a read from ARUSER. WUSER is
sampled only on lanes whose strobes are set.

Address map and slice hash
--------------------------

Addresses are 40-bit physical byte addresses, and every address is memory. The
block never answers DECERR on its own account and forwards every miss to
memory, whose response codes it passes on.

With a line address ``LA = PA[39:6]`` and ``k`` the log2 of the slice count
(3 in slc8, 1 in slc2):

- ``slice = LA[k-1:0] XOR fold(LA[33:k])``, where the fold XORs the upper
  bits in k-bit groups: bit ``j`` of ``LA[33:k]`` (counting from 0) goes into
  slice bit ``j mod k``;
- ``set = LA[k+9:k]``;
- ``tag = LA[33:k+10]`` (21 bits in slc8, 23 in slc2).

Consecutive lines therefore go to consecutive slices, and a line address is
rebuilt from slice, set and tag. In slc8 slices 0 to 3 use memory port 0 and
slices 4 to 7 memory port 1. In slc2 both slices use the one memory port. Each
memory port reaches all of memory.

For example, in slc8 the line address 0x000000041 has LA[2:0] = 1 and upper
bits 0x8 (bit 3 of LA[33:3]), so the fold contributes slice bit 0, the slice is
1 XOR 1 = 0 and the set is 8.

Requests
--------

Bursts
~~~~~~

The request ports take INCR bursts of up to 256 beats, WRAP bursts of 2, 4, 8
and 16 beats, and FIXED bursts, of every size up to the bus width, narrow and
unaligned. A burst is split into line operations (line ops), one per 64 B line
it touches, issued in address order for INCR, in wrap order starting at the
line of the first beat for WRAP, and one per beat for FIXED. Each line op asks
only for the 32 B beats it needs and names the one that holds the first
requested byte as its critical beat, which is returned first.

A WRAP burst that starts part-way into its container enters the line of its
first beat twice, once at the start and once after the wrap. A WRAP read
whose container is at most 64 B is one line op. A larger WRAP read gives that
first line two read line ops, the part before the wrap first, and each is
looked up and counted on its own. A write is cut where its address wraps back
to the container base, so that line gets two write line ops with disjoint
strobes, the one before the wrap first. Each is decided on its own, which
means that a full-line WRAP write starting mid-line is seen as two partial
writes (a miss then fetches the line from memory). The poison rule below
applies to each line op separately.

Outcomes on hit and miss
~~~~~~~~~~~~~~~~~~~~~~~~

Each line op is looked up in its slice and decided at the slice's commit point.
The table gives the outcome by request type and hint. A full-line write has all
64 byte strobes of the line set.

.. list-table::
   :header-rows: 1

   * - Request
     - Hit
     - Miss
   * - Read, normal or stash hint
     - data returned, line becomes most recently used
     - line fetched from memory and allocated in a way of the partition's mask
   * - Read, no-allocate
     - as normal hit
     - line fetched and returned, not allocated
   * - Full-line write, normal or stash
     - data written, line dirty
     - line allocated dirty in the partition's mask, no memory read
   * - Partial write, normal or stash
     - bytes written, line dirty
     - line fetched, the written bytes merged, line allocated dirty
   * - Write, no-allocate
     - as normal hit
     - bytes written to memory with their strobes, nothing allocated

A hit ignores the partition and its mask and never changes the line's owner. A
partition whose mask is empty never allocates, so its misses behave as
no-allocate. When a miss allocates, the victim is chosen among the ways of the
requester's mask as the tag pipeline notes give (invalid first, then masked
tree-PLRU). A dirty victim is written back to memory with a full-line write.

A miss to a line that another miss is already fetching joins that fetch
(secondary miss). Reads always join. A write joins only while no read waits on
that fetch, otherwise it waits until the fetch completes and then takes the hit
path. A request to a line whose write-back is still pending is answered from
the write-back buffer if it is a read and the whole line is buffered, and
otherwise waits until memory has acknowledged the write-back.

Write responses
~~~~~~~~~~~~~~~

A write line op is acknowledged when it commits in its slice. The port returns
B when every line op of the burst has committed, in AWID order per ID. BRESP is
OKAY, or EXOKAY for a successful exclusive write. Errors that memory reports
later for a write-back or a no-allocate write are not returned on B. They go to
the error log and raise the interrupt.

Read responses
~~~~~~~~~~~~~~

RRESP is set per beat:

- OKAY for good data;
- EXOKAY for an exclusive read that the block treats as exclusive;
- SLVERR when any word of the 32 B internal beat that the R beat is cut from
  is poisoned, with RUSER marking the poisoned lanes (on a 128-bit port both R
  beats cut from one 32 B beat carry its code);
- SLVERR or DECERR copied from memory when the line op's fill came back with
  that code, on every beat of that line op.

Read data for a line op that missed and whose fill failed is what memory
returned, with the bytes of writes merged into the fill before the read. A
later read of the same line misses again, unless writes had merged into the
failed fill (see Poison).

Exclusive access
~~~~~~~~~~~~~~~~

An exclusive access (AxLOCK set) of at most 64 B that follows the AXI rules
(address aligned to the total size, a power-of-two total size, at most 16
beats, no FIXED burst, and the whole access inside one line) is exclusive.
Any other exclusive access is performed as a normal one and answered OKAY.

Each slice keeps eight reservations of (port, ID, line) at its commit
point. An exclusive read sets the reservation for its port and ID, replacing
the one it had, and returns EXOKAY. Any committed write to a line clears every
reservation on that line. An exclusive write with a live reservation for its
port, ID and line is performed, clears the line's reservations and is answered
EXOKAY. Without one it writes nothing and is answered OKAY. Evicting the line
does not touch its reservations. When the table is full, a new reservation
replaces the oldest one.

Poison and errors
~~~~~~~~~~~~~~~~~

Tags carry a (36,29) SECDED code and data a (72,64) code per 64-bit word. A
single-bit error is corrected in flight and the stored copy is rewritten. A
poisoned word is stored with its check bits XORed with a fixed mask of odd
weight that is no column of the code. Its syndrome is that mask for every data
value, and one further bit flip gives an even, uncorrectable syndrome, so a
poisoned word stays poisoned after any single upset. An uncorrectable data
word is treated as poisoned.

Poison enters on WUSER or on memory RUSER and travels with the data through
every buffer. It leaves on RUSER with SLVERR, and on memory WUSER when a
poisoned line is written back. The data bytes of a poisoned word are not
defined. A word loses its poison only when one line op writes all eight of
its bytes. The transfers of one burst that fall into one line op count
together, but two line ops that each write part of a word leave it poisoned,
as does any partial write into a poisoned word. A written word carries the
poison of its WUSER lanes.

A fill answered with SLVERR or DECERR is not allocated and its readers get that
code. If writes merged into it, the line is allocated dirty, the written bytes
are kept, and every 64-bit word that was not fully written is poisoned.

An uncorrectable tag entry is invalidated, logged as fatal, and sets the sticky
occupancy-inexact status, because its partition field can't be trusted. A
write-back answered with an error loses the only copy of that line. It is
logged as fatal with the line address and raises the interrupt, and the line's
contents are undefined from then on.

Reset and initialization
------------------------

``rst_ni`` is the only reset of the block, which is one clock domain, so a
reset always covers the whole block. Its assertion is asynchronous and clears
every flop at once. Its release passes a two-flop synchronizer in
``slc_top`` and then a tree of reset stages. A stage is a flop that its parent
reset clears and that loads 1, so it asserts with its parent and releases one
cycle after it. We give each region of the layout its own leaves, so that no
reset net spans more than one region, and every leaf sits two stages below
the synchronizer, so that every unit leaves reset in the same cycle.

.. list-table::
   :header-rows: 1

   * - Region
     - First stage (in ``slc_top``)
     - Leaves
   * - request port p
     - ``g_port[p].u_rst_stage``
     - ``u_rst_stage`` in ``slc_port``
   * - crossbar
     - ``u_rst_xbar``
     - ``u_rst_stage`` in ``slc_xbar_req`` and in ``slc_xbar_rsp``
   * - memory port m
     - ``g_mem[m].u_rst_stage``
     - ``u_rst_stage`` in ``slc_mem``
   * - registers
     - ``u_rst_regs``
     - ``u_rst_stage`` in ``slc_csr`` and in ``slc_part``, ``u_rst_init`` for
       the initialization flop in ``slc_top``
   * - slice s
     - ``g_slice[s].u_rst_stage``
     - in ``slc_slice``: ``u_rst_stage`` for the slice logic and
       ``g_group[g].u_rst_stage`` for each of the four data bank groups

We number cycles from the release. Edge 1 is the first rising edge of
``clk_i`` at which the synchronizer's first flop samples ``rst_ni`` high, and
cycle n is the clock period that starts with edge n. A release close to a
clock edge can be taken at either of two edges, because ``rst_ni`` is
asynchronous, and the counts then start one edge later.

.. list-table::
   :header-rows: 1

   * - Cycle
     - State
   * - 1
     - first synchronizer flop released
   * - 2
     - synchronizer output released
   * - 3
     - first stages released
   * - 4
     - leaves released, so every unit is out of reset and takes its first
       new state at edge 5, and the slices start their initialization
   * - 5
     - PREADY high, RREADY and BREADY high on the memory ports

After reset every slice writes all 1,024 tag sets invalid with valid check
bits and clears its PLRU state, which takes about 1,030 cycles.
STATUS.INIT_DONE is set when every slice has finished.

No port accepts a transfer while the logic behind it is in reset or
initializing. From the assertion of ``rst_ni`` the ports behave as follows.

.. list-table::
   :header-rows: 1

   * - Interface
     - Behavior
   * - AXI request ports
     - AWREADY, WREADY and ARREADY are low until the cycle after the one in
       which STATUS.INIT_DONE is set. BVALID and RVALID are low.
   * - AXI memory ports
     - ARVALID, AWVALID and WVALID are low until a slice sends a fill
       request or a write-back, which none does before its initialization
       ends. RREADY and BREADY are low until cycle 5 and high from then on.
   * - APB
     - PREADY is low until cycle 5 and PSLVERR is low. A transfer whose access
       phase starts earlier is held with wait states and completes in cycle 5.
       A read returns the reset values and a write takes effect at edge 6.
   * - ``irq_o``
     - low

A requester may therefore present AW, W or AR in the first cycle after
``rst_ni`` rises, and an APB master may start a transfer then. The transfer
waits and is served normally. Once out of reset, APB has no wait states.

A reset loses the cache contents, dirty lines included, and every transaction
in flight. The requesters and the memory must be reset together with the block,
as AXI requires. After reset the partition tables hold their reset values
(every mask 16'hFFFF, decay off). A reset during initialization starts it
again.

Ordering
--------

The block serializes all line ops to one line at that line's slice commit point
and keeps that order in the data. A line op never commits ahead of an older
line op to the same line in the same slice. The order of line ops that meet
elsewhere is as follows.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Reads with one ID on one port
     - data returned in issue order
   * - Writes with one ID on one port
     - B returned in issue order
   * - Reads with different IDs on one port
     - order free; responses may interleave at line boundaries
   * - Read and write to one line on one port
     - order free until B of the write has been received
   * - Two ports to one line
     - order free; the commit order in the slice decides, and every read
       returns the data of the last write committed before it
   * - Line ops of one burst
     - each line op commits atomically; line ops of one burst to different
       slices commit in any order
   * - Exclusive write racing a write from another port
     - the exclusive write succeeds only if it commits before the other
       write; the order between them is free
   * - Partition commit during traffic
     - each line op uses the tables as they stood when it was looked up; the
       trace records the table version
   * - Memory responses across IDs
     - any order is accepted

The block never has a read and a write, or two writes, to one line outstanding
on a memory port together.

Commit trace
------------

The design has no trace port. The top-level testbench binds a monitor
(``tb_commit_mon``) to the commit point of every slice, which builds one
``trace_t`` record per slice per cycle from the commit-point signals and
stamps it with the testbench's own cycle count. A record with ``valid`` set
describes one op at the commit point, including installs, initialization
steps and parks.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``cycle``
     - the testbench's cycle count
   * - ``slice``
     - slice index
   * - ``op``
     - read, write, install, initialization, walker, flush or rewrite step
   * - ``outcome``
     - the decision at commit, see below
   * - ``line``, ``set``, ``way``
     - line address, set, and the way hit, allocated or installed
   * - ``part``, ``hint``, ``excl``, ``port``, ``id``
     - the request's partition, hint, exclusive flag, port and AXI ID
   * - ``victim_valid``, ``victim_dirty``, ``victim_line``, ``victim_part``
     - the line evicted by this commit, if any
   * - ``tbl_version``
     - partition table version the op read
   * - ``epochs``, ``armed``
     - global epochs and armed flags of all sixteen partitions, read at T3
       with the tables (0 in slc2)
   * - ``stamp``
     - stamp left in the op's way after the commit (0 in slc2)
   * - ``again``
     - flush step only: the set will be visited again, because another line
       still matches or no write-back entry was free
   * - ``scrub``
     - walk step only: a data scrub of ``way`` was queued

For a flush step, ``line`` and ``victim_line`` both hold the address of the
line that was cleaned or dropped. The walk step of set 0 is where a slice
latches the ``epochs`` it read, so a reference model can rebuild the epoch
view of every slice from the walk records alone (Decay and the walker, Stamps
and the epoch view).

.. list-table::
   :header-rows: 1

   * - Outcome
     - Meaning
   * - ``OUT_RD_HIT``, ``OUT_WR_HIT``
     - read or write hit
   * - ``OUT_RD_MISS``
     - read miss, fetch started, victim evicted, new tag written
   * - ``OUT_RD_MISS_NOALLOC``
     - read miss, fetch started, nothing allocated
   * - ``OUT_WR_MISS_FULL``
     - full-line write or stash miss, installed dirty at once
   * - ``OUT_WR_MISS_PARTIAL``
     - partial write miss, fetch and merge, new tag written dirty
   * - ``OUT_WR_AROUND``
     - no-allocate write miss, written to memory
   * - ``OUT_RD_MERGE``, ``OUT_WR_MERGE``
     - secondary miss joined an open fetch
   * - ``OUT_RD_FORWARD``
     - read answered from a pending write-back
   * - ``OUT_PARK``
     - op parked in the replay queue, it commits again later
   * - ``OUT_EXCL_FAIL``
     - exclusive write without reservation, nothing written
   * - ``OUT_INSTALL``, ``OUT_INSTALL_DROP``
     - fill installed, or a failed fill's way invalidated
   * - ``OUT_INIT``, ``OUT_WALK``, ``OUT_FLUSH_CLEAN``, ``OUT_FLUSH_INV``,
       ``OUT_RCW``, ``OUT_SKIP``
     - maintenance steps

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Target
   * - Read-hit bandwidth, every port streaming reads over a resident set
     - at least 115 B per cycle (slc8), 29 B per cycle (slc2)
   * - Unloaded read-hit latency
     - at most 16 cycles, counted in rising edges from the AR handshake to
       the first R handshake
   * - Memory bandwidth
     - one data beat per cycle per memory port each way (32 B in slc8, 16 B
       in slc2)

Measured figures are in the README with the make target that measured them.
