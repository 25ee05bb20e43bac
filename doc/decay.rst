Decay and the walker
====================

In slc8 every partition can give its lines a lifetime. A line that its owner
has not touched for three epochs is dead, and a dead line is replaced ahead of
any live line in the requester's mask. Each partition keeps its own epoch
length and decay enable in the partition tables (Registers, Partition tables).
slc2 has no stamps and no epoch generators, so its lines never decay.

Epoch generators
----------------

``slc_part`` holds one generator per partition, with a 2-bit global epoch
``G[p]`` that starts at 0 after reset. While decay is on, a cycle counter runs
and the epoch advances by one (modulo 4) when the counter reaches
2^EPOCH_LOG2. EPOCH_LOG2 is stored clamped to 12 to 26 (Registers, PART_CFGn).
While decay is off the counter is held at 0 and the epoch does not move.

A step of partition ``p`` is held until every slice has started a new walker
pass since the previous step of ``p``. A held step only stretches the epoch.
The counter stops at 2^EPOCH_LOG2 and the step is taken in the first cycle in
which it is allowed, so an epoch that is not held lasts exactly 2^EPOCH_LOG2
cycles. The first step after reset is not held. Because of the hold, a
slice's latched epochs never fall more than one step behind.

A slice reports a pass start with a one-cycle pulse (``pass_start_o``) in
the cycle after the walk step of set 0 read the global epochs. A pulse that
arrives in the cycle of a step of ``p`` or in the cycle after it may carry
epochs read before that step, so it does not count as a start since that
step.

Each generator also keeps an armed flag ``A[p]``. A commit that turns decay on
for ``p``, or changes its EPOCH_LOG2 while decay stays on, clears ``A[p]`` and
restarts the counter from 0, and ``A[p]`` is set again by the third step after
that commit. A commit that leaves the decay enable and EPOCH_LOG2 of ``p``
unchanged does not touch its generator. Turning decay off clears ``A[p]``.
The epoch value itself is never reset by a commit.

The global epochs and armed flags are broadcast with the active tables, in the
same cycle to every slice.

Stamps and the epoch view
-------------------------

Every tag entry in slc8 holds a 2-bit stamp in the low bits of its key. A
slice does not use the global epochs directly. At the start of each walker
pass its tag pipeline latches them, so it holds two copies per partition:

- ``E_cur``, the epochs latched at the start of the current pass;
- ``E_prev``, the epochs latched at the start of the previous pass.

The walker pointer ``P`` counts the sets whose walk step has committed in the
current pass (0 to 1024). For an operation on set ``s`` the view of partition
``p`` is ``V[p] = E_cur[p]`` if ``s < P`` and ``E_prev[p]`` otherwise. After
reset ``E_cur``, ``E_prev`` and every stamp are 0 and ``P`` is 1024.

A pass starts with the walk step of set 0. That step reads the global epochs
at T3 like any other operation reads the tables. At its commit the slice sets
``E_prev`` to the old ``E_cur``, ``E_cur`` to the epochs that the step read,
and ``P`` to 1. Every later walk step of set ``s`` sets ``P`` to ``s + 1`` at
its commit. The commit trace gives the global epochs and armed flags that
each operation read (``epochs``, ``armed``), so a reference model can rebuild
the view of every slice from the walk records.

Stamps are written from the view of the line's owner:

- an allocating miss or a full-line write miss stamps the new line with
  ``V[p]`` of the requester's partition;
- a read hit or a write hit on a line whose owner has decay on and whose
  stamp differs from ``V[owner]`` rewrites the stamp to ``V[owner]``, in the
  set write of a write hit or in a set write of its own for a read hit;
- an install leaves the stamp written at miss commit, unless an
  uncorrectable tag error removed the line in between, in which case the
  install writes ``V[p]`` of the MSHR's partition;
- a write that merges into an open MSHR sets the dirty bit and keeps the
  stamp.

The refresh on a hit needs decay on for the owner but not ``A[p]``. A hit
never changes the owner, so the stamp always follows the owner's epoch.

The dead rule
-------------

A valid line owned by partition ``p`` is dead when all of the following hold,
with the tables and view read by the operation at T3:

- decay is on for ``p`` in the active table;
- ``A[p]`` is set;
- ``(V[p] - stamp) mod 4 = 3``.

A line touched in the current or the previous epoch of its view is therefore
never dead, and a commit that turns decay off makes every line of the
partition live from the next lookup on. After a commit that turns decay on or
changes EPOCH_LOG2, no line of the partition is dead before three full epochs
have passed, because the counter restarts and ``A[p]`` needs three steps.

Victim choice
-------------

An allocating miss picks its victim among the ways in the requester's mask
that are not fill-pending, in this order:

1. the lowest invalid way;
2. the lowest dead way, of any owner;
3. the tree-PLRU way.

Hits ignore the masks. slc2 uses invalid, then PLRU.

The walker
----------

Each slice has a walker in ``slc_maint``. It visits the sets in order, one
walk step per set, through the tag pipeline (T0 to T4). A new pass starts
every 2^12 cycles, counted from the end of initialization, or as soon as the
previous pass has finished if that pass ran late. A pass that has not
finished 2^12 cycles after its start is late, and STATUS of the walker
(Registers, Walker and scrub) records that. The walker takes tag slots that no
new request uses, and it takes the slot ahead of new requests when it falls
behind a linear schedule that reaches 1,024 sets 256 cycles before the end
of the pass (``15 x issued < 4 x t`` after ``t`` cycles of the pass, with
``issued`` the walk steps taken so far). The Maintenance notes give the
details. Installs, replays and correctable-error
rewrites always come first.

At the walk step of set ``s`` the tag pipeline does the following, with the
``E_cur`` and ``E_prev`` of the pass the step belongs to (for set 0 the
pair latched by the step itself):

- every valid line whose owner ``p`` stepped (``E_cur[p] != E_prev[p]``) and
  for which ``(E_prev[p] - stamp) mod 4 = 3`` gets ``stamp + 1``, so a line
  dead under ``E_prev`` stays dead under ``E_cur`` and stamps never alias;
- every tag entry with a correctable error is written back corrected;
- an entry with an uncorrectable error is invalidated and reported, as for
  any other lookup (Tag pipeline, Tag errors);
- if a data scrub is due, a read-correct-write of one line is queued.

The set is written only if one of the first three applies. The restamp does
not depend on the decay enable or on ``A[p]``. In slc2 the walker scrubs and
rewrites tag errors only.

Data scrub
----------

With WALK_CFG.SCRUB_EN set, walk step ``s`` of pass ``n`` (passes counted per
slice from 0 after reset) scrubs way ``(n >> k) mod 16`` of set ``s`` when
``s mod 2^k = n mod 2^k``, with ``k`` = WALK_CFG.SCRUB_SHIFT (0 to 10). A
scrub pass thus covers every line of the slice once in ``16 x 2^k`` walker
passes. The scrub is queued only if the way is valid and not fill-pending at
the commit of the walk step. It is a read-correct-write in the data array's
in-order queue, so it reads the line after every older data operation on it
and writes back only the words it corrected. A younger read hit may go ahead
of it, which changes neither the read's data and response nor the errors
logged. A word with an uncorrectable
error is written back poisoned and reported. Poisoned words are left as they
are.
