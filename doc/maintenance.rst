Maintenance
===========

After reset each slice's ``slc_maint`` writes all 1,024 tag sets invalid with
valid check bits and clears the PLRU array, one set per cycle, all slices in
parallel. The request ports stay not-ready until every slice has finished.

Flush
-----

The flush engine is not built yet. This section holds the rules it must follow.

A flush selects lines by partition, by address range or by way mask, with the
operation CLEAN, INV or CLEAN_INV. Each slice walks its sets through the tag
pipeline and removes or cleans at most one matching line per step, visiting a
set again until no matching line is left in it. MSHRs that match the selector
when the flush starts are marked, and when a marked MSHR closes its line is
processed like any other matching line. A flush command while one runs is
refused and flagged. Ops that commit after the flush starts are not ordered
against it.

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
