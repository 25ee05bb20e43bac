Registers
=========

Software reaches the cache through an APB4 slave on the block clock. The
address is 12 bits wide and the data 32 bits. Every register is one aligned
32-bit word, and PADDR[1:0] are ignored. The slave has no wait states
(PREADY is always high) and answers from the first cycle after reset. A write
updates only the bytes whose PSTRB bit is set. PPROT is accepted and ignored.

An access to an address that holds no register, including the reserved
ranges below, completes with PSLVERR asserted. Such a read returns 0 and such
a write changes nothing. Writes to read-only registers are ignored without an
error, and the write-only COMMIT register reads as 0.

The C header ``slc_regs.h`` in ``sw/`` gives the same offsets, field masks and
shifts under the names used here, with an ``SLC_`` prefix.

Register map
------------

=============  ==================  ======  =============================================
Offset         Name                Access  Description
=============  ==================  ======  =============================================
0x000          ID                  RO      Block identification
0x004          CONFIG              RO      Build configuration
0x008          STATUS              RO      Commit, initialization, occupancy and flush state
0x00C          COMMIT              WO      Copies the shadow partition tables to the active ones
0x010          VERSION             RO      Active table version
0x014-0x01C    (reserved)                  Global controls
0x020-0x03C    (reserved)                  Flush command, selector, base and size
0x040-0x05C    (reserved)                  Walker and scrub settings
0x060-0x07C    (reserved)                  Interrupt status, enable and W1C clear
0x080-0x0BC    (reserved)                  Error log with kind, slice, set, way, syndrome and address
0x0C0-0x0FC    (reserved)                  Error counters
0x100-0x13C    PART_CFG0-15        RW      Shadow table entry of partition n at 0x100 + 4n
0x140-0x1FC    (reserved)                  Partition extensions
0x200-0x23C    OCCUPANCY0-15       RO      Lines held by partition n, at 0x200 + 4n
0x240-0x27C    RD_HITS0-15         RO      Read hits of partition n, at 0x240 + 4n
0x280-0x2BC    RD_MISSES0-15       RO      Read misses of partition n, at 0x280 + 4n
0x2C0-0xFFC    (reserved)
=============  ==================  ======  =============================================

The flush, walker, interrupt and error registers are not built yet. Their
ranges answer with PSLVERR, the interrupt output stays low and the flush
command to the slices stays idle.

Identification and configuration
--------------------------------

ID (0x000, RO, reset 0x534C4301)

=======  ========  =======  ==========================================
Bits     Field     Reset    Description
=======  ========  =======  ==========================================
31:8     CODE      0x534C43 ASCII "SLC"
7:0      REVISION  0x01     Register map revision
=======  ========  =======  ==========================================

CONFIG (0x004, RO, reset 0x10102482 in slc8 and 0x10101221 in slc2)

=======  =========  =====  ====  ==============================================
Bits     Field      slc8   slc2  Description
=======  =========  =====  ====  ==============================================
31:24    WAYS       16     16    Ways per set
23:16    PARTS      16     16    Hardware partitions
15:12    MEM_PORTS  2      1     AXI4 memory ports
11:8     PORTS      4      2     AXI4 request ports
7:4      SLICES     8      2     1 MiB slices
3:2      (reserved) 0      0
1        DECAY      1      0     Epoch stamps and line decay are present
0        VARIANT    0      1     0 for slc8, 1 for slc2
=======  =========  =====  ====  ==============================================

Partition tables
----------------

Each partition has a way mask, a decay enable and an epoch length of
2^EPOCH_LOG2 cycles. Software writes the shadow table through PART_CFGn and
reads it back from the same registers. Nothing in the shadow table reaches the
slices until a commit. A 1 written to COMMIT[0] copies all sixteen shadow
entries to the active tables in one cycle. If the COMMIT write completes in
cycle n (the access phase, with PSEL, PENABLE and PREADY high), every slice
sees the new tables and VERSION advances by one from cycle n+1 on. A write of
0 to COMMIT, or a write with PSTRB[0] low, does nothing.

The slices read the active tables once per operation, so an operation in the
tag pipeline during a commit uses either the old or the new tables as a whole
and records which version it used.

PART_CFGn (0x100 + 4n, RW, reset 0x0C00FFFF)

=======  ==========  ======  ====================================================
Bits     Field       Reset   Description
=======  ==========  ======  ====================================================
31:29    (reserved)  0
28:24    EPOCH_LOG2  12      Epoch length is 2^EPOCH_LOG2 cycles, 12 to 26
23:17    (reserved)  0
16       DECAY       0       Lines of the partition decay after three idle epochs
15:0     WAYS        0xFFFF  Ways the partition may allocate into, bit w for way w
=======  ==========  ======  ====================================================

The fields sit in separate bytes, so one field can be written alone with
PSTRB. An EPOCH_LOG2 write below 12 stores 12 and one above 26 stores 26, and
the register reads back the stored value. We clamp rather than reject the
write so that the other fields of the same write still land. In slc2 the
DECAY and EPOCH_LOG2 fields are read-only and hold their reset values.

A partition whose mask is 0 never allocates, and its misses behave as
no-allocate. The hardware does not check that masks are exclusive, which is
left to software.

The global epochs that the decay logic broadcasts with the active tables are
held at 0 in this release, because the epoch generators are not built yet.

COMMIT (0x00C, WO, reads 0)

=======  ==========  ======  ====================================================
Bits     Field       Reset   Description
=======  ==========  ======  ====================================================
0        COMMIT      0       Write 1 to copy the shadow tables to the active tables
=======  ==========  ======  ====================================================

VERSION (0x010, RO, reset 0)

=======  ==========  ======  ====================================================
Bits     Field       Reset   Description
=======  ==========  ======  ====================================================
7:0      VERSION     0       Advances by one per commit and wraps at 256
=======  ==========  ======  ====================================================

Status
------

STATUS (0x008, RO, reset 0x00000001)

=======  ===========  ======  ==================================================
Bits     Field        Reset   Description
=======  ===========  ======  ==================================================
3        FLUSH_BUSY   0       A flush is running in some slice
2        INEXACT      0       Sticky until reset: a tag entry was lost to an uncorrectable error, so occupancy can be too high
1        INIT_DONE    0       Every slice has finished its reset initialization and the request ports accept transfers
0        COMMIT_DONE  1       The active tables hold the last shadow writes; cleared by a PART_CFGn write, set by a commit
=======  ===========  ======  ==================================================

A commit takes effect in the cycle after its write, so a STATUS read that
follows a COMMIT write always finds COMMIT_DONE set. The registers can be
programmed before INIT_DONE is set.

Counters
--------

The counters add up the events of all slices. Each is kept per partition and
indexed by the partition ID of the line or request.

=============  ======  =====  ======  ===================================================
Register       Access  Bits   Reset   Description
=============  ======  =====  ======  ===================================================
OCCUPANCYn     RO      17:0   0       Valid lines owned by partition n
RD_HITSn       RO      31:0   0       Read lookups of partition n that hit, wrapping at 2^32
RD_MISSESn     RO      31:0   0       Read lookups of partition n that missed, wrapping at 2^32
=============  ======  =====  ======  ===================================================

Bits 31:18 of OCCUPANCYn read as 0. The counters cannot be written or cleared,
and software takes differences. A slice reports an event in the cycle after its
commit point decides it, and the counters include it three cycles later.
Because the read data is taken in the APB setup phase, a read returns every
event that reached ``slc_part`` at least four cycles before the access phase.
Occupancy is exact unless STATUS.INEXACT is set.
