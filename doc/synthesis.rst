Synthesis
=========

The design is synthesized with the OpenROAD flow scripts on ASAP7 at 600 MHz
(1667 ps) and the netlist is timed with OpenSTA at the slow corner. Every RAM
of the design sits behind one of two wrappers, ``slc_ram_sp`` and
``slc_ram_1r1w``. In simulation they are behavioral arrays. Under the
``SYNTHESIS`` define, which the flow's slang front end and our elaboration
script both set, they have a second view that maps the array onto the PDK's
macros.

RAM mapping
-----------

An array of 4,096 bits or fewer stays in flops, because the flow refuses
larger memories. A larger array is tiled with one macro type, several macros
deep and several wide. The write data is split across the columns of a tile
row, only the addressed row is enabled, and the read data of the row that was
read is selected by a multiplexer one cycle later. Single-port arrays use the
fakeram macros and 1R1W arrays the fakeregfile macros, with the write mask tied
high. Among the candidates below the wrapper picks the macro whose tiling has
the smallest footprint with a 2 um halo on every side, so the choice follows
the parameters and needs no override.

==================  ======  ==================================
Macro               Ports   Organization
==================  ======  ==================================
fakeram7_2048x39    1RW     2048 x 39
fakeram7_256x256    1RW     256 x 256
fakeram_256x128     1RW     256 x 128
fakeram_256x64      1RW     256 x 64
fakeram7_256x32     1RW     256 x 32
fakeram7_128x64     1RW     128 x 64
fakeregfile_128x64  1R1W    128 x 64
fakeregfile_64x64   1R1W    64 x 64
fakeregfile_32x46   1R1W    32 x 46
==================  ======  ==================================

The tiling of each array follows. The line buffers are assumed to hold one
32 B beat per word, with 32 strobe and 4 poison bits where the architecture
calls for them. The wrapper tiles whatever shape the unit instantiates, and
the elaboration log gives the actual macro count.

=========================  ==============  ==================  ===========  =======================
Array                      Organization    Macro               Tiling       Macros
=========================  ==============  ==================  ===========  =======================
Tag                        1024 x 576 SP   fakeram_256x64      4 x 9        36 per slice
PLRU                       1024 x 15 1R1W  fakeregfile_128x64  8 x 1        8 per slice
Data bank                  8192 x 288 SP   fakeram7_2048x39    4 x 8        32 per bank, 128 per slice
MSHR line buffers          48 x 292 1R1W   fakeregfile_64x64   1 x 5        5 per slice
Write-back line buffers    32 x 292 1R1W   fakeregfile_32x46   1 x 7        7 per slice
Slice write data buffer    32 x 292 1R1W   fakeregfile_32x46   1 x 7        7 per slice
Port read return buffer    96 x 260 1R1W   fakeregfile_128x64  1 x 5        5 per port
=========================  ==============  ==================  ===========  =======================

Tiling is given as rows by columns. A data bank is 312 bits wide in macros, so
24 bits per word are unused. The PLRU array fills only 15 of the 64 bits of
its macros, because the wrapper does not fold several narrow words into one
macro word.

Read contract
-------------

Read data is valid only in the cycle after a read, that is after a cycle with
``req_i`` high and ``we_i`` low on ``slc_ram_sp``, or with ``re_i`` high on
``slc_ram_1r1w``. In every other cycle ``rdata_o`` is undefined. A unit that
needs the word for longer must copy it into its own register in that cycle.
The rule holds for every size, including arrays that stay in flops, because
the mapping follows the parameters and a resized array can move onto macros.
The behavioural models drive X on ``rdata_o`` in every cycle where the rule
gives no valid word, and Verilator turns that X into random values, so a
reader that breaks the rule fails in simulation. Every reader in the design
either takes the word in the cycle after its read or reads again while its
consumer stalls.

A wrapper maps an array of 4,096 bits or fewer onto a macro as well when its
``MACRO`` parameter is set. The slice sets it for queue and table payloads
that no CAM or arbiter reads every cycle, so that they leave the cell count.

We settled the rule from the PDK's views of the macros:

- In the Liberty views (``lib/NLDM``) the read data has a single timing arc,
  ``rising_edge`` from the read clock with no ``when`` condition
  (``rd_out`` from ``clk`` on the fakeram macros, ``rdata_out`` from ``rclk``
  on the fakeregfile macros). The output may therefore change after any
  clock edge, whether or not the macro was enabled.
- The fakeram behavioral models in ``platforms/asap7/verilog`` drive the
  output to X on every clock edge with ``ce_in`` low. With ``ce_in`` and
  ``we_in`` high they drive the old word of the written address. The output
  therefore holds neither while the macro is idle nor while it is written.
- The fakeregfile models in the same folder have the single-port pin list of
  the fakeram macros, while the LEF and Liberty views have separate read and
  write ports (``rclk``, ``ren_in``, ``raddr_in``, ``wclk``, ``wen_in``,
  ``waddr_in``, ``wdata_in``, ``wmask_in``). The models do not match the
  macros, so only the Liberty arc above applies to them.

For a 1R1W array the wrapper promises the old word when a read meets a write
to the same address. We assume the regfile macros read before they write on
the shared clock edge, which their Liberty views cannot confirm.

Elaboration check
-----------------

``make elab`` runs ``syn/elab.sh`` for each variant on the whole design, with
``slc_top_slc8`` or ``slc_top_slc2`` as the top. The script fails on any of
these:

- a variable or net that nothing drives, an input port connected to nothing,
  or a latch inferred from ``always_comb`` (slang analysis, as errors);
- a missing module or port (Yosys ``hierarchy -check``);
- a combinational loop, a net with two drivers, or a used wire without a
  driver (Yosys ``check -assert`` after ``proc`` and ``flatten``);
- any latch cell left in the netlist.

The macros are read as black boxes from ``syn/asap7_macros.v``, which declares
their ports and nothing else. The script prints one line per variant. A
missing tool fails the run.

Flow synthesis
--------------

``make synth VARIANT=slc8`` runs ``syn/synth.sh``, which expands the
variant's file list and calls the flow's ``synth`` step with ``syn/config.mk``
and ``syn/constraints.sdc``. Synthesis is hierarchical. The whole design keeps
the slice, port, crossbar, memory port, partition and register modules, and
``make synth-slice`` keeps the units inside one slice instead. Results go to
``build/syn/``.

The slang front end gives every instance its own module, named after the
instance path (``slc_slice$slc_top_slc8.u_top.g_slice[0].u_slice``), so the
flow's ``SYNTH_KEEP_MODULES`` never matches a plain module name. Instead,
``syn/hierarchy.tcl`` runs in the flow's canonicalize step and marks the kept
units by that prefix. It fails when a unit matches no module. The flow's own
size rule, which would keep every module above 1,000 gates, is switched off.

The same script lets the slices share one netlist. The copies of the slice
module tree are compared with the first one, leaving out the path names and
the numbers of internal names, and every matching instance is pointed at the
first copy. A copy that differs stops the run. The slice index is an input,
so all copies match and the slice is synthesized once per variant.

``syn/sta.sh`` then reads the netlist into OpenSTA with the libraries the
flow mapped to, the slow corner (``SS``) cells and the macros, and applies
the same SDC. Recovery and removal checks are off, because the reset net is
not buffered before placement, so only data pins are timed. The script
prints the worst setup slack, the total negative slack, the number of failing
endpoints and the worst path ending in each kept module, with its logic depth
in cells. It fails on a missing netlist or report, an OpenSTA error or a line
of the summary that it cannot parse. The 200 worst endpoints and the 20 worst
full paths are written next to the synthesis report.

The constraints time every data port with a maximum delay of 30% of the
period and a minimum delay of 20 ps against the one clock. The reset input is
excluded, because it is asserted asynchronously and released through the
reset synchronizer.

Both scripts also take a top module and a file list, so that a unit can be
checked alone before the whole design exists.

Results
-------

Every figure below comes from the slow corner at 1667 ps. Cell counts
include the macros, and slack is in ps. The "before" rows are the RTL as it
stood with decay, walker and flush in place and before the slice was
restructured for area and timing. The "first pass" rows follow the first
restructuring, and the rows without a label are the RTL as it is now, after
the second (Slice area budget).

=================================  ===========================================================  ==================================
Run                                Result                                                       Make target
=================================  ===========================================================  ==================================
slc8, whole design, before         1,575,566 cells, worst slack -753, total negative slack      ``make synth VARIANT=slc8``
                                   -5,089,218 over 17,452 endpoints
slc8 slice, before                 168,197 cells (191 macros), worst slack -1,361, total        ``make synth-slice VARIANT=slc8``
                                   negative slack -1,846,784 over 3,612 endpoints
slc8, whole design, first pass     1,104,485 cells (1,752 macros), worst slack -43, total       ``make synth VARIANT=slc8``
                                   negative slack -706 over 18 endpoints
slc8 slice, first pass             107,139 cells (213 macros), worst slack -191, total          ``make synth-slice VARIANT=slc8``
                                   negative slack -1,971 over 50 endpoints
slc2, whole design, first pass     297,878 cells (453 macros), worst slack -43, total           ``make synth VARIANT=slc2``
                                   negative slack -170 over 4 endpoints
slc8, whole design                 945,600 cells (1,776 macros), worst slack -29, total         ``make synth VARIANT=slc8``
                                   negative slack -48 over 2 endpoints, slice 84,107 cells
slc8 slice                         88,581 cells (216 macros), worst slack +38, no failing       ``make synth-slice VARIANT=slc8``
                                   endpoint
slc2, whole design                 261,029 cells (459 macros), worst slack +60, no failing      ``make synth VARIANT=slc2``
                                   endpoint, slice 78,107 cells
=================================  ===========================================================  ==================================

The whole design synthesizes the slice once. A slc8 run takes about half an
hour and a slc2 run about a quarter of an hour on one core, and a slice alone
about ten minutes. The slice alone carries the 30% port delays of the SDC on
its own ports, so paths that start at its inputs are pessimistic against the
whole design, and its mapping differs from the slice inside the whole design
by a few thousand cells.

Worst paths
-----------

The worst path that ends in each kept module of the slc8 slice run and of
the two whole designs follows, for the modules with less than 300 ps of
slack. Depth is the number of cells between the launching and the capturing
flop, port or macro pin.

====================  ======  =====  ===============================================================
Module                Slack   Depth  Worst path
====================  ======  =====  ===============================================================
slc_port (slc8)       -29     24     ``s_awsize_i`` to the write burst state (``u_wr.cur_valid_q``),
                                     an input with 30% delay
slc_port (slc2)       60      24     ``s_awsize_i`` to ``u_wr.cur_remaining_q``
slc_maint             38      32     replay park ready flop through the slice request unit's hold
                                     to the flush sweep pointer (slice run)
slc_tagpipe           114     32     T3 op register through the lookup to ``t4_lookup_q``
                                     (slice run)
slc_replay            183     33     commit trace valid to the park entry register (slice run)
slc_mshr              194     33     commit trace valid to the install arbiter mask (slice run)
slc_slice (slc2)      221     26     commit record to the MSHR buffer's touched register
slc_mshr_buf          221     26     MSHR merge count to the forward register (slice run)
slc_slice (slc8)      253     23     MSHR merges owed to the MSHR buffer's touched register
slc_data_err          292     25     data bank macro output through SECDED to the rewrite queue
                                     (slice run)
====================  ======  =====  ===============================================================

The slice meets 1667 ps in the slice run and in both whole designs. The one
failing group left is the write burst state of the slc8 ports (-29 ps, 2
endpoints), which starts at ``s_awsize_i`` with 500 ps of input delay. The
write path now computes the first op of a burst with one add per AxSIZE and
selects by ``s_awsize_i`` at the end, which meets by 125 ps in a run of
``slc_port`` alone and by 60 ps in slc2, but the slc8 design maps it 29 ps
short. A register stage on the AW channel would remove it at the cost of a
cycle from AW to the first write op.

The paths that failed in the first pass are gone. The MSHR releases its
entries from a register and the replay queue decides its issue choice for
each commit case in parallel, so the commit record no longer reaches the
issue choice. The PLRU array has its own read address flop and a registered
write, and the T3 lookup selects per partition before it selects per way.
The response queue chooses its array read from registered state, so the
crossbar's pops reach only the address step of the read. Once the queue had
been sized for a full queue, this path failed by -54 ps in the whole slc8
design.

Slice area budget
-----------------

``make synth-slice VARIANT=slc8`` maps ``slc_slice`` to 79,103 cells, of
which 217 are macros, so the slice holds 78,886 cells of logic against the
requirement of under 60,000. Before this pass it held 88,365 (88,581 cells
with 216 macros). The table gives the cells of each kept unit without its
kept children and without macros: before this pass (the second pass), now,
and the budget of the architecture plan, whose lines add up to 60,000 with
no margin. Rows that name several modules add up their kept modules (the tag
pipeline is ``slc_tagpipe`` with ``slc_tagpipe_store``,
``slc_tagpipe_lookup``, ``slc_repl``, ``slc_tagpipe_decide``,
``slc_tagpipe_commit``, ``slc_tagpipe_setwr`` and ``slc_tagpipe_fields``;
``slc_mshr`` with ``slc_mshr_mark``; ``slc_data`` with ``slc_data_opq``,
``slc_data_info``, ``slc_data_write`` and ``slc_data_err``). The slice meets
1667 ps in the same run, with a worst setup slack of +81 ps and no failing
endpoint.

======================  ================  ======  ======  ==========================================================
Unit                    Before this pass  Now     Budget  What it must hold
======================  ================  ======  ======  ==========================================================
tag pipeline                      30,338  21,572  17,000  three copies of the set, 16 syndromes, per-way tag, range
                                                          and stamp tests, stage records, field table control
slc_replay                         8,228   8,243   4,000  CAM on 16 line addresses, age order, wake, payload array
slc_excl                           2,411   1,585   1,500  eight reservations, all compared at T4
slc_mshr, mark                    14,398  14,558   9,000  CAM on 24 line addresses, per-entry state, free index
slc_mshr_buf                       4,712   4,712   3,000  merge of one beat with its strobes, forward register
slc_wb                             4,742   4,737   4,000  16 line addresses with a CAM for forwarding, entry state
slc_data and parts                 6,238   6,227   6,000  op queue, strobe merge and stage registers of one beat
slc_data_array                     6,762   6,682   6,000  data decoder and encoder, bank macro flops, read select
slc_slice_rsp                      6,085   6,085   5,500  per-port response heads over one 1R1W array
slc_slice_ack                        475     475     500  per-port ack heads, ack payload in a 1R1W array
slc_slice_err                        853     853     500  error event queues
slc_maint                          1,431   1,440   1,500  reset initialization, walker and flush engine
slc_slice_req                      1,686   1,711   1,500  per-port read queues and write headers in 1R1W arrays
slc_slice                              6       6          glue
Total                             88,365  78,886  60,000
======================  ================  ======  ======  ==========================================================

Only the tag pipeline, ``slc_excl``, ``slc_slice_req`` and the slice glue
were restructured in this pass. The small moves of the other units follow
from their new neighbours (the commit record now leaves the tag pipeline with
request fields straight from a macro, and the slice has no trace port).

Tag pipeline, measured first
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``slc_tagpipe`` was split into kept submodules before any cut, and the slice
was synthesized once in that state, so that every cut below was chosen by
measured cells. The split itself cost about 600 cells at the new boundaries
(30,338 before, 30,932 after). Cells and flops of each kept module, with
the largest items of its ``synth_stat`` report:

======================  ======  =====  ================================================================
Module                  Cells   Flops  Largest items
======================  ======  =====  ================================================================
slc_tagpipe              5,079    875  stage records of T1-T4 (99 bits each), hazard records of T2-T4,
                                       the T4 lookup record (235 bits), issue choice and set holds
slc_tagpipe_store       13,259  1,333  T3 and T4 copies of the set with their loads, the wrapper's 4:1
                                       read mux over the tag rows (576 bits), 16 syndrome trees on the
                                       RAM outputs, 16 full correctors, 1,412 buffers
slc_tagpipe_lookup       7,876     69  seven epoch facts selected per way, 32 range compares, hit and
                                       victim field selects, 16 tag compares
slc_tagpipe_setwr        2,924    654  set write register and its per-bit edit multiplexer behind a way
                                       decode
slc_tagpipe_commit       1,020    372  commit record with load enables, trace record (200 flops)
slc_tagpipe_decide         499      0  commit decision
slc_repl                   275      0  victim choice
======================  ======  =====  ================================================================

Now the same modules hold 3,584 (462 flops), 8,438 (1,226), 6,043 (156),
2,372 (664), 355 (122), 368 and 275 cells, and the new field table 137 (16
flops and one regfile macro). The cuts, each measured in a slice run:

- The commit trace and the cycle counter left the RTL; the benches bind a
  monitor to the commit point (``dv/top/tb_commit_mon.sv``). The request
  fields that only the commit record and the data op read (24 bits) wait in
  a 32 x 24 field table on a regfile macro, indexed by the write data buffer
  line or a read slot, and are read at T4 from the T4 slot register. The
  exclusive check moved to T4, where its compares are shared with the update,
  so ``slc_excl`` lost its T3 CAM. Together: tag pipeline 30,932 to 29,970,
  ``slc_excl`` 2,439 to 1,584.
- The set store takes the four tag rows into T3 through a one-hot AND-OR
  instead of the wrapper's multiplexer, forms the syndromes from the T3
  register, and repairs one bad way per cycle with one shared corrector:
  ``slc_tagpipe_store`` 13,205 to 9,265.
- The lookup copies no entry: T4 reads the hit or victim entry through its
  focus way. Dead and restamp are one per-way test of an owner's flag and
  epoch, the stale test of a hit moved to T4, and the range compare is the
  package rule split at the tag: ``slc_tagpipe_lookup`` 7,969 to 5,855,
  decision and commit record 953 to 745.
- The pass start moved to the T3-to-T4 move of the walk step of set 0, which
  removes the forwarding of pending epochs; an op's set is its line's set
  field; the hazard CAMs answer for the op in T2, so T2 keeps no copy of the
  answers: ``slc_tagpipe`` 4,476 to 3,584.
- The set write decodes the ways of its new word before its register, and the
  corrector writes its way by the one-hot pick: ``slc_tagpipe_setwr`` 2,922 to
  2,372, ``slc_tagpipe_store`` 9,265 to 8,438.

No cut moved a cycle count of a figure. Two cycle counts moved off the
figures: a set with k bad tag ways spends k extra cycles in T3 instead of
one, and an exclusive op commits no earlier than its second T4 cycle. The
``slc8`` figures are unchanged: read-hit latency 15 cycles, read-hit
bandwidth 128 and 127.1 B/cycle, isolation exact.

What the pass cannot remove
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Tag pipeline, 21,572 against 17,000:

- The three copies of the set (T3, T4 and the set write register, 1,728
  flops) with their loads (row choice, correction and hold at T3, hold at T4,
  new way at the set write) and their buffers, about 7,500 cells. Writing
  the set from the T4 register instead of its own copy would save about 1,700
  cells and cost the T4 slot behind every set write, about 1.6 tag slots per
  cycle with misses at memory rate and a restamping walker, which misses the
  walker deadline (design review A1). Looking up from the RAM outputs
  instead of a T3 copy would save about 2,000 cells and put SECDED, compare
  and victim choice behind the macro's 218 ps output in one cycle, which
  misses 1667 ps, or costs a stage and a cycle of read-hit latency (15 to 16,
  no margin left).
- The 16 syndromes, about 1,600 cells. Forming them for eight ways per cycle
  would halve them and add a T3 cycle to every op: read-hit latency 15 to 16
  and half the tag rate.
- The per-way range compares, about 1,500 cells. One comparator shared by
  the two bounds over two T3 cycles would save about 750 and double the T3
  time of every range flush step (design review A3).
- The per-way stamp test with the epoch view, about 1,800 cells. It is what
  the dead-first victim order and the walker's restamp need; three mappings
  of the per-way select were measured (one-hot AND-OR, index mux, decoded
  stamp) and the one-hot AND-OR kept.
- Release tracking of the hazard records (about 320 cells), the set holds
  of T0 (about 340), the T4 focus read (about 430) and the stage records.
- The flow's speed-oriented mapping: buffers are about 11% of the tag
  pipeline's cells, and most 2:1 multiplexers map to two cells. The
  area-oriented mapping is being measured separately.

``slc_excl``, 1,585 against 1,500: eight reservations of 39 bits, all
compared in every cycle, because the check of an exclusive write, the entry
an exclusive read replaces and the entries a write clears read them at T4.
Fewer entries would break the requirement of at least eight, and an owner
map on a macro would cost more silicon than the flops (design review A6).

``slc_slice_req``, 1,711 against 1,500: the held request register (71 bits)
serves the read bypass and the stall copy of the RAM word. Dropping the
bypass would add a cycle to read-hit latency (15 to 16).

The replay payload shrank from 35 to 13 bits per entry, so its 16 x 13
array is now below the size at which a macro pays for itself (A6); moving
it back to flops is for the owner of ``slc_replay`` to decide.
