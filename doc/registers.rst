Registers
=========

Software reaches the cache through an APB4 slave on the block clock. The
address is 12 bits wide and the data 32 bits. Every register is one aligned
32-bit word, and PADDR[1:0] are ignored. Out of reset the slave has no wait
states. After reset PREADY stays low until the register block has left reset,
as given in the interface specification under Reset and initialization.
Inside the block ``slc_csr`` and ``slc_part`` each hold a leaf stage that
releases one cycle after their ``rst_ni``, and PREADY rises one cycle after
the leaf. A write updates only the bytes whose PSTRB bit is set. PPROT is
accepted and ignored.

A write takes effect at the clock edge that ends its access phase. A cause,
report or error that reaches its register at that same edge is kept (the bit
stays set, the error is logged).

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
0x014-0x01C    (reserved)
0x020          FLUSH_CMD           WO      Starts a flush with its operation and selector
0x024          FLUSH_SEL           RW      Partition and way mask of the flush selector
0x028          FLUSH_BASE_LO       RW      Flush range base, bits 31:6
0x02C          FLUSH_BASE_HI       RW      Flush range base, bits 39:32
0x030          FLUSH_SIZE_LO       RW      Flush range size in bytes, bits 31:6
0x034          FLUSH_SIZE_HI       RW      Flush range size in bytes, bits 40:32
0x038          FLUSH_STATUS        RW      Busy, done and refused
0x03C          (reserved)
0x040          WALK_CFG            RW      Data scrub enable and rate
0x044          WALK_STATUS         RW      Late walker passes, per slice
0x048-0x05C    (reserved)
0x060          IRQ_STATUS          RW      Interrupt causes, write 1 to clear
0x064          IRQ_ENABLE          RW      Interrupt enables
0x068-0x07C    (reserved)
0x080          ERR_LOG_INFO        RW      First logged error: kind, slice, set, way, flags
0x084          ERR_LOG_ADDR_LO     RO      Line address of the logged error, bits 31:6
0x088          ERR_LOG_ADDR_HI     RO      Line address of the logged error, bits 39:32
0x08C          ERR_LOG_SYNDROME    RO      Syndrome of the logged error
0x090          ERR_LOG_LOST        RO      Errors not logged because the log was full
0x094-0x0BC    (reserved)
0x0C0-0x0D4    ERR_COUNT0-5        RO      Error counters by kind
0x0D8-0x0FC    (reserved)
0x100-0x13C    PART_CFG0-15        RW      Shadow table entry of partition n at 0x100 + 4n
0x140-0x1FC    (reserved)                  Partition extensions
0x200-0x23C    OCCUPANCY0-15       RO      Lines held by partition n, at 0x200 + 4n
0x240-0x27C    RD_HITS0-15         RO      Read hits of partition n, at 0x240 + 4n
0x280-0x2BC    RD_MISSES0-15       RO      Read misses of partition n, at 0x280 + 4n
0x2C0-0xFFC    (reserved)
=============  ==================  ======  =============================================

Identification and configuration
--------------------------------

ID (0x000, RO, reset 0x534C4301)

=======  ========  ========  ==========================================
Bits     Field     Reset     Description
=======  ========  ========  ==========================================
31:8     CODE      0x534C43  ASCII "SLC"
7:0      REVISION  0x01      Register map revision
=======  ========  ========  ==========================================

CONFIG (0x004, RO, reset 0x10102482 in slc8 and 0x10101221 in slc2)

=======  ==========  =====  ====  ==============================================
Bits     Field       slc8   slc2  Description
=======  ==========  =====  ====  ==============================================
31:24    WAYS        16     16    Ways per set
23:16    PARTS       16     16    Hardware partitions
15:12    MEM_PORTS   2      1     AXI4 memory ports
11:8     PORTS       4      2     AXI4 request ports
7:4      SLICES      8      2     1 MiB slices
3:2      (reserved)  0      0
1        DECAY       1      0     Epoch stamps and line decay are present
0        VARIANT     0      1     0 for slc8, 1 for slc2
=======  ==========  =====  ====  ==============================================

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

A commit that turns decay on for a partition or changes its EPOCH_LOG2
restarts that partition's epoch generator, and its lines cannot be dead
before three full epochs have passed. Turning decay off makes every line of
the partition live from the next lookup on. The Decay and the walker notes
give the rules, and the cycle timing of ``slc_part`` is as follows:

- An epoch that is not held is visible to the slices for exactly
  2^EPOCH_LOG2 cycles. After a commit in cycle n that restarts the generator,
  the first step is visible from cycle n + 1 + 2^EPOCH_LOG2.
- A slice's pass start (``pass_start_i``, high in the cycle after the walk
  step of set 0 read the tables) counts for the hold only if it arrives at
  least one cycle after the new epoch became visible. An earlier pass start
  latched the old epoch. The first step after reset is not held.
- A step that falls in the cycle of a commit is taken under the old settings,
  and the commit then restarts the generator as above.
- The armed flag is visible from the cycle in which the third step after the
  last restart is visible. A commit that restarts the generator or turns
  decay off clears it from cycle n + 1.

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
3        FLUSH_BUSY   0       Same as FLUSH_STATUS.BUSY
2        INEXACT      0       Sticky until reset: a tag entry was lost to an uncorrectable error, so occupancy can be too high
1        INIT_DONE    0       Every slice has finished its reset initialization and the request ports accept transfers
0        COMMIT_DONE  1       The active tables hold the last shadow writes; cleared by a PART_CFGn write with any PSTRB bit set, set by a commit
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

Flush
-----

A write to FLUSH_CMD with PSTRB[0] set starts a flush in every slice with the
operation and selector written, and with FLUSH_SEL, FLUSH_BASE and FLUSH_SIZE
as they hold at that moment. Later writes to the selector registers do not
change a running flush. The selectors and operations are defined in the
Maintenance notes. A write with PSTRB[0] low does nothing.

If the FLUSH_CMD write completes in cycle n, the slices get the start in cycle
n + 1, and FLUSH_STATUS.BUSY and STATUS.FLUSH_BUSY are set from cycle n + 1
on, so a read right after the command always finds BUSY set. They stay set
until the flush is done in every slice.

Each accepted command flips a toggle that travels with the command, and each
slice returns the toggle of the last command it finished from a flop. BUSY
clears once every slice has returned the toggle of the running command, so a
done left from an earlier command never ends a later one. BUSY clears, and
DONE and IRQ_STATUS.FLUSH_DONE are set, two cycles after the last slice
returns the toggle, because the toggles are registered on their way to the
register block.

A command is refused while BUSY is set, and a command with OP 0 or SEL 3 is
always refused. A refused command sets REFUSED and changes nothing else.

The range size is held in lines, 35 bits wide. A size of 2^40 bytes or more
is cut to 2^34 lines, every line of the address space, so the range runs from
the base to the top of the address space. The slices always receive a range
flush as a range, the whole space included.

FLUSH_CMD (0x020, WO, reads 0)

=======  ==========  ======  ====================================================
Bits     Field       Reset   Description
=======  ==========  ======  ====================================================
5:4      SEL         0       0 partition, 1 address range, 2 way mask
1:0      OP          0       1 CLEAN, 2 INV, 3 CLEAN_INV
=======  ==========  ======  ====================================================

FLUSH_SEL (0x024, RW, reset 0)

=======  ==========  ======  ====================================================
Bits     Field       Reset   Description
=======  ==========  ======  ====================================================
19:16    PART        0       Partition for the partition selector
15:0     WAYS        0       Ways for the way selector, bit w for way w
=======  ==========  ======  ====================================================

FLUSH_BASE_LO (0x028) and FLUSH_BASE_HI (0x02C) hold the byte address of the
first line of the range, bits 31:6 in FLUSH_BASE_LO[31:6] and bits 39:32 in
FLUSH_BASE_HI[7:0]. FLUSH_SIZE_LO (0x030) and FLUSH_SIZE_HI (0x034) hold the
size in bytes, bits 31:6 in FLUSH_SIZE_LO[31:6] and bits 40:32 in
FLUSH_SIZE_HI[8:0]. The other bits read as 0 and all four reset to 0.

FLUSH_STATUS (0x038, RW, reset 0)

=======  ==========  ======  ====================================================
Bits     Field       Reset   Description
=======  ==========  ======  ====================================================
2        REFUSED     0       A flush command was refused; write 1 to clear
1        DONE        0       A flush has completed; write 1 to clear
0        BUSY        0       A flush is running (read-only)
=======  ==========  ======  ====================================================

Walker and scrub
----------------

WALK_CFG (0x040, RW, reset 0)

=======  ===========  ======  ===================================================
Bits     Field        Reset   Description
=======  ===========  ======  ===================================================
11:8     SCRUB_SHIFT  0       Scrub rate: one set in 2^SCRUB_SHIFT per walker pass; values above 10 store 10
0        SCRUB_EN     0       Walk steps queue data scrubs
=======  ===========  ======  ===================================================

WALK_STATUS (0x044, RW, reset 0)

=======  ===========  ======  ===================================================
Bits     Field        Reset   Description
=======  ===========  ======  ===================================================
7:0      LATE         0       Bit n: a walker pass of slice n did not finish within 2^12 cycles; write 1 to clear
=======  ===========  ======  ===================================================

Bits of slices that the variant does not have read as 0. A LATE bit and
IRQ_STATUS.WALK_LATE are set two cycles after the slice reports the late
pass, and a report that reaches them at the edge at which a clearing write
takes effect leaves the bit set.
WALK_CFG reaches the walkers from the cycle after its write.

Interrupts
----------

``irq_o`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE,
and it follows a write to either register from the next cycle. A cause sets
its IRQ_STATUS bit whatever the enable, and software clears it by writing 1.
A cause that reaches its bit at the edge at which the clearing write takes
effect leaves the bit set.
The reset enables select the two fatal causes, WB_ERR and TAG_UE.

IRQ_STATUS (0x060, RW, W1C, reset 0) and IRQ_ENABLE (0x064, RW, reset 0x22)

=======  ===========  ===================================================
Bits     Field        Cause
=======  ===========  ===================================================
7        WALK_LATE    A walker pass ran late
6        FLUSH_DONE   A flush completed
5        WB_ERR       A write-back was answered with SLVERR or DECERR (fatal)
4        FILL_ERR     A fill was answered with SLVERR or DECERR
3        DATA_UE      Uncorrectable data error
2        DATA_CE      Correctable data error
1        TAG_UE       Uncorrectable tag error (fatal)
0        TAG_CE       Correctable tag error
=======  ===========  ===================================================

Error log
---------

The log holds the first error reported after it was last cleared. Later
errors while it is full are only counted in ERR_LOG_LOST and set OVERFLOW.
Writing 1 to ERR_LOG_INFO.VALID clears the log, OVERFLOW and ERR_LOG_LOST.
Every error is counted in its ERR_COUNT register and sets its IRQ_STATUS bit,
logged or not.

Each slice can report one error per cycle, so several can arrive together.
When the log is empty, the error of the lowest slice is logged and the others
count as lost. Errors that reach the log at the edge at which a clearing
write takes effect find it empty, so the first of them is logged. A slice that has to drop error
events reports their number on ``err_lost_o``, which should never happen in
normal operation. Such an error counts in ERR_LOG_LOST and sets OVERFLOW, but its kind is
unknown, so it reaches no ERR_COUNT register and no IRQ_STATUS bit.

The log is updated two cycles after a slice reports an error, and the
counters, ERR_LOG_LOST, OVERFLOW and IRQ_STATUS three cycles after it. A read
whose setup phase is three or more cycles after the report sees all of them.

ERR_LOG_INFO (0x080, RW, reset 0)

=======  ==========  ====================================================
Bits     Field       Description
=======  ==========  ====================================================
25:16    SET         Set of the error for tag and data errors, not defined for memory response errors (kinds 5 and 6)
15:12    WAY         Way of the error for tag and data errors, not defined for memory response errors (kinds 5 and 6)
10:8     SLICE       Slice that reported the error
7        FATAL       Tag UE or write-back error: the data of the line is lost
6:4      KIND        1 tag CE, 2 tag UE, 3 data CE, 4 data UE, 5 write-back error, 6 fill error
1        OVERFLOW    An error was not logged: it found the log full or a slice dropped it
0        VALID       The log holds an error; write 1 to clear the log
=======  ==========  ====================================================

ERR_LOG_ADDR_LO (0x084) and ERR_LOG_ADDR_HI (0x088) give the line address of
the error as a byte address, bits 31:6 in ERR_LOG_ADDR_LO[31:6] and bits
39:32 in ERR_LOG_ADDR_HI[7:0]. For a tag UE the tag cannot be trusted, and
the address is the one of the operation that found the error. ERR_LOG_SYNDROME
(0x08C) holds the 7-bit tag or 8-bit data syndrome in bits 7:0, and 0 for
memory response errors. ERR_LOG_LOST (0x090) counts the errors that were not
logged, saturating at 2^32 - 1. While VALID is clear, the other log fields
and registers read as 0.

ERR_COUNTn (0x0C0 + 4n, RO, reset 0) counts errors of one kind over all
slices and wraps at 2^32: n = 0 tag CE, 1 tag UE, 2 data CE, 3 data UE, 4
fill errors, 5 write-back errors.
