Maintenance
===========

After reset each slice's ``slc_maint`` writes all 1,024 tag sets invalid with
valid check bits and clears the PLRU array, one set per cycle, all slices in
parallel. The request ports stay not-ready until every slice has finished.

Flush
-----

Software starts a flush with a selector and an operation (Registers, Flush).
Each slice walks its sets in order through the tag pipeline (T0 to T4), one
flush step per set visit. A step processes at most one matching line, the
lowest matching way, and the set is visited again until no line in it
matches, so a set without a match costs one tag slot. Flush steps take the
maintenance slot ahead of walker steps and ahead of new requests. Installs,
replays and correctable-error rewrites come first.

A line matches when it is valid, not fill-pending, and selected:

=========  ==============================================================
Selector   Line selected
=========  ==============================================================
PARTID     The owner partition of the line equals FLUSH_SEL.PART
RANGE      The line address is in ``[base, base + size)``, with base and size
           in bytes from FLUSH_BASE and FLUSH_SIZE, both line aligned; a size
           of 0 selects nothing, and the range ends at the top of the 40-bit
           address space
WAY        The way of the line is set in FLUSH_SEL.WAYS
=========  ==============================================================

The operations act on a matching line as follows:

=========  ================================  ==============================
Operation  Dirty line                        Clean line
=========  ================================  ==============================
CLEAN      Written back, stays valid, clean  Not matched
INV        Dropped, its data is discarded    Dropped
CLEAN_INV  Written back and dropped          Dropped
=========  ================================  ==============================

A write-back takes a write-back entry and a victim read in the data queue,
like the eviction of a dirty victim. A step that needs a write-back entry
when none is free does nothing and visits the set again. Each step writes the
set once and removes at most one line, so the occupancy counters stay exact.

MSHRs that match the selector when the flush starts are marked. For an MSHR
the partition is the requester's, the line is the MSHR's line and the way is
the way it will fill. MSHRs that will not install (no-allocate) are not
marked. A marked MSHR installs as usual, and when its install commits the
flush engine visits its set again. Ops that commit after the flush starts are
not ordered against it, so a line filled by a later miss may or may not be
flushed.

A flush is done only when all of the following hold:

- the walk is complete and every marked line has been processed;
- every write-back the flush caused has been acknowledged;
- every write-back entry, write-arounds included, that was pending when the
  flush started, or that was allocated before the walk and the marked MSHRs
  finished, has received its B response.

The last rule covers a dirty line that an ordinary miss evicts while the
walker is still on its way to that set. The walker then finds no copy of the
line, but its data is still on the way to memory, so reporting done before
that write-back is acknowledged would let software read stale memory, or let
an INV flush's late write overwrite newer memory contents.

A flush command while a flush runs in any slice is refused. It changes
nothing and sets FLUSH_STATUS.REFUSED, and the running flush completes
unchanged. A command with operation 0 or selector 3 is refused in the same
way.
