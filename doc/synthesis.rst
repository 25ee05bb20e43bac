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
period against the one clock, and with a minimum delay of 20 ps on inputs and
-40 ps on outputs. The reset input is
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
restructuring and the "second pass" rows the second. The rows without a
label are the RTL after the third pass (Slice area budget), and the "bank
groups" rows the RTL with the data array in bank groups, its decode stage,
the T4 launch, the reset tree and the flush wait. The "layout fixes" rows
are the RTL of commit 7154df5, which adds the fill register at
the MSHRs, the write-back unit's registered send path and forward
generations, the data unit's merge stage and the two flush offer registers.
The "boundaries" rows are commit 3ccd75c, with the block boundaries
registered in every unit.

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
slc8, whole design, second pass    945,600 cells (1,776 macros), worst slack -29, total         ``make synth VARIANT=slc8``
                                   negative slack -48 over 2 endpoints, slice 84,107 cells
slc8 slice, second pass            88,581 cells (216 macros), worst slack +38, no failing       ``make synth-slice VARIANT=slc8``
                                   endpoint
slc2, whole design, second pass    261,029 cells (459 macros), worst slack +60, no failing      ``make synth VARIANT=slc2``
                                   endpoint, slice 78,107 cells
slc8, whole design                 843,087 cells (1,784 macros), worst slack -8, total          ``make synth VARIANT=slc8``
                                   negative slack -698 over 88 endpoints
slc8 slice                         75,861 cells (217 macros), worst slack +52, no failing       ``make synth-slice VARIANT=slc8``
                                   endpoint
slc2, whole design                 236,624 cells (461 macros), worst slack -9, total            ``make synth VARIANT=slc2``
                                   negative slack -180 over 22 endpoints
slc2 slice                         70,629 cells (217 macros), worst slack +113, no failing      ``make synth-slice VARIANT=slc2``
                                   endpoint
slc8, whole design, bank groups    939,836 cells (1,784 macros), worst slack +90, no failing    ``make synth VARIANT=slc8``
                                   endpoint, slice 81,065 cells
slc2, whole design, bank groups    261,816 cells (461 macros), worst slack +127, no failing     ``make synth VARIANT=slc2``
                                   endpoint, slice 76,160 cells
slc8 slice, bank groups            87,450 cells (217 macros), worst slack +8, no failing        ``make synth-slice VARIANT=slc8``
                                   endpoint
slc2 slice, bank groups            82,289 cells (217 macros), worst slack -26, total negative   ``make synth-slice VARIANT=slc2``
                                   slack -48 over 3 endpoints
slc8, whole design, layout fixes   953,428 cells (1,784 macros), worst slack +90, no failing    ``make synth VARIANT=slc8``
                                   endpoint
slc2, whole design, layout fixes   264,879 cells (461 macros), worst slack +111, no failing     ``make synth VARIANT=slc2``
                                   endpoint
slc8 slice, layout fixes           89,153 cells (217 macros), worst slack +118, no failing      ``make synth-slice VARIANT=slc8``
                                   endpoint
slc2 slice, layout fixes           84,122 cells (217 macros), worst slack +138, no failing      ``make synth-slice VARIANT=slc2``
                                   endpoint
slc8, whole design, boundaries     1,017,791 cells, worst slack +120, no failing endpoint        ``make synth VARIANT=slc8``
slc2, whole design, boundaries     280,387 cells, worst slack +115, no failing endpoint          ``make synth VARIANT=slc2``
slc8 slice, boundaries             97,883 cells (217 macros), worst slack +96, no failing       ``make synth-slice VARIANT=slc8``
                                   endpoint
slc2 slice, boundaries             92,699 cells (217 macros), worst slack +88, no failing       ``make synth-slice VARIANT=slc2``
                                   endpoint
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
slc_slice (slc8)      -8      3      data array write register (``u_data.u_array.write_q``) to the
                                     bank request register (``req_q``)
slc_slice (slc2)      -9      3      the same path
slc_slice_req         52      34     commit record to a write queue count (slice run)
slc_mshr_buf          86      30     MSHR merges owed to the line buffer's touched register (slice
                                     run)
slc_slice_rsp         87      23     fill valid to the response queue's room count (slice run)
slc_port (slc8)       95      21     ``s_arsize_i`` to the read issue queue, an input with 30% delay
slc_maint             99      28     commit record to the flush step weight (slice run)
slc_port (slc2)       99      27     return buffer head register to its next head
slc_tagpipe_store     210     27     commit record to the T3 set words (slice run)
slc_part (slc8)       213     20     ``apb_paddr_i`` to an epoch counter
====================  ======  =====  ===============================================================

Every failing endpoint of both whole designs is a bank request register of
the data array (88 in slc8, 22 in slc2), and the slice alone meets 1667 ps
with +52 ps. Each failing path is three cells deep: the write register of a
bank has only an inverted output, and the one inverter behind it drives the
write enables of the bank's 32 macros and the request logic, 33 loads with no
buffer before placement, for about 1,050 ps. Placement buffers such a net,
and a separate copy of the register for the request logic would remove the
path in the RTL. The AW register slice at the ports removed the write path
that failed in the second pass, at one cycle from AW to the first write op.

The paths that failed in the first pass are gone. The MSHR releases its
entries from a register and the replay queue chooses its offer from
registered state, so the commit record does not reach the issue choice. The
PLRU array has its own read address flop and a registered write, and the T3
lookup selects per partition before it selects per way. The response queue
chooses its array read from registered state, so the crossbar's pops reach
only the address step of the read.

Slice area budget
-----------------

With the block boundaries registered (commit 3ccd75c), ``make synth-slice
VARIANT=slc8`` maps ``slc_slice`` to 97,883 cells, of which 217 are macros,
so the slice holds 97,666 cells of logic against the requirement of under
60,000, and the "Now" column below gives its units. Before the boundary
registers it mapped to 89,153 cells, 88,936 of logic (the "Before" column). After the third pass, before the data array
was split into bank groups, it held 75,644 (75,861 cells with 217 macros),
and before that pass 88,365. With the bank groups it held 87,233, and the
fixes for the unit layouts since then added 1,703: the MSHRs' fill register
and fill queue head (743), the data unit's merge stage (1,215) and the two
flush offer registers (161), against small savings elsewhere. The table gives the cells of each kept unit
without its kept children and without macros: after the third pass, now,
and the budget of the architecture plan, whose lines add up to 60,000 with
no margin. Rows that name several modules add up their kept modules (the tag
pipeline is ``slc_tagpipe`` with ``slc_tagpipe_store``,
``slc_tagpipe_lookup``, ``slc_repl``, ``slc_tagpipe_decide``,
``slc_tagpipe_commit``, ``slc_tagpipe_setwr`` and ``slc_tagpipe_fields``;
``slc_mshr`` with ``slc_mshr_cam``, ``slc_mshr_state``, ``slc_mshr_serve``,
``slc_mshr_install``, ``slc_mshr_fill_queue`` and ``slc_mshr_mark``;
``slc_data`` with ``slc_data_seq``, ``slc_data_opq``, ``slc_data_info``,
``slc_data_write`` and ``slc_data_err``). The bank groups
(``slc_data_group``, four instances) have their own line, which the plan's
budget does not cover. The slice meets 1667 ps in the same run, with a worst
setup slack of +8 ps and no failing endpoint.

======================  ================  ======  ======  ======  ==========================================================
Unit                    Third pass        Before  Now     Budget  What it must hold
======================  ================  ======  ======  ======  ==========================================================
tag pipeline                      21,860  22,202  23,342  17,000  three copies of the set, 16 syndromes, per-way tag, range
                                                                  and stamp tests, stage records, field table control,
                                                                  critical beats of the read slots
slc_replay                         6,511   6,734   6,684   4,000  CAM on 16 line addresses, age order, wake, payload array
slc_excl                           1,585   1,585   1,582   1,500  eight reservations, all compared at T4
slc_mshr and parts                14,418  15,199  15,541   9,000  CAM on 24 line addresses, per-entry state, free index
slc_mshr_buf                       3,441   3,441   3,441   3,000  merge of one beat with its strobes, one output register
slc_wb                             4,800   4,890   4,702   4,000  16 line addresses with a CAM for forwarding, entry state,
                                                                  the kept entry
slc_data and parts                 5,753   7,716   9,956   6,000  op queue, strobe merge and stage registers of one beat,
                                                                  launch, G, D and M stage records
slc_data_array                     6,661   4,015   6,208   6,000  data decoder and encoder, 4:1 select and its register
slc_data_group (four)                     12,696  11,531          access registers, write word, part select and read
                                                                  register of each bank group
slc_slice_rsp                      6,085   5,806   8,931   5,500  per-port response heads over one 1R1W array
slc_slice_ack                        475     475     475     500  per-port ack heads, ack payload in a 1R1W array
slc_slice_err                        853     792     793     500  error event queues
slc_maint                          1,489   1,670   1,743   1,500  reset initialization, walker and flush engine
slc_slice_req                      1,707   1,698   2,720   1,500  per-port read queues and write headers in 1R1W arrays
slc_slice                              6      17      17          glue and reset leaves
Total                             75,644  88,936  97,666  60,000
======================  ================  ======  ======  ======  ==========================================================

The bank groups cost more than the plan's estimate of 1,300 to 2,200
cells. Each group maps to 3,206 cells, of which 633 are flops (its own
288-bit write word and 288-bit read register among them) and most of the
rest the four-part read select and the load enables of those registers.
The array's central part shrank by 2,587 cells with the 16-part select gone.
The shared write-back forward counters are applied (``slc_wb`` below). The
other cuts that cost no figure have not been applied yet.

``make synth-slice VARIANT=slc2`` maps the slc2 slice to 84,122 cells with
217 macros, so 83,905 cells of logic, with a worst setup slack of +138 ps.
Before the two flush offer registers it missed by 26 ps over 3 endpoints,
from the tag store's T3 set entries through the tag pipeline's maintenance
ready to the flush engine's sweep register.

The tag pipeline, ``slc_excl`` and ``slc_slice_req`` were restructured as
described below. The other units changed in these ways:

- ``slc_replay`` compares only the line bits above the slice hash, chooses
  its offer from registered queue state with a one-hot select of the offered
  line (about 370 cells, against about 1,480 for an indexed read), and keeps
  the 13-bit remainder of the request in its payload array.
- ``slc_mshr`` is split into its fill queue, CAM, entry state, target
  service and install parts. The CAM compares the line bits above the slice
  hash, with the set bits compared once against the looked-up set. The line
  buffer's two-deep response queue became one output register, and a beat
  that meets a held output is read again (MSHRs and write-back entries).
- The data unit's commit decode, op queue and beat sequencer moved into
  ``slc_data_seq``, the exclusive and scrub flags into the op field array,
  and the write stage builds its data from one-hot byte selects.

We measured the flow's area-oriented mapping (``ABC_AREA = 1``) once, on the
second-pass RTL: ``make synth-slice VARIANT=slc8`` gave 95,869 cells and a
worst setup slack of -197 ps over 54 endpoints, so it is not used.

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
  area-oriented mapping gives more cells and fails timing (above).

``slc_excl``, 1,585 against 1,500: eight reservations of 39 bits, all
compared in every cycle, because the check of an exclusive write, the entry
an exclusive read replaces and the entries a write clears read them at T4.
Fewer entries would break the eight reservations of the specification, and an owner
map on a macro would cost more silicon than the flops (design review A6).

``slc_slice_req``, 1,711 against 1,500: the held request register (71 bits)
serves the read bypass and the stall copy of the RAM word. Dropping the
bypass would add a cycle to read-hit latency (15 to 16).

``slc_replay``, 6,511 against 4,000: the line CAM (16 x 31 bits, about
980 cells), the wake-up selects by which each entry picks one of 24 MSHR and
16 write-back release bits (about 1,100), 867 flops with about 800
write-enable multiplexers for the line, wait and age bits, and the offered
line select (about 370). The low slice bits of each line (about 128 cells)
could move to the payload array only if T1 took them from the payload, a
pipeline change that was not made. The rest would need fewer entries, and
the plan asks for at least 16 so that hits keep flowing past parked ops.

``slc_mshr`` and its parts, 14,418 against 9,000: with this mapping each
stored bit costs about three cells. The CAM's 840 stored bits (a 31-bit key
and the way for 24 entries) cost about 2,500 cells and its compares 744, and
the entry state holds 636 reset flops. The rest needs a change of structure:
a CAM on a partial key, confirmed from an array one cycle later, would hold
a miss that matches a partial key for that cycle at T2, or fewer entries
would cut the lines in flight below the 24 MSHRs per slice of the
requirements.

``slc_mshr_buf``, 3,441 against 3,000: the merge of one beat with its
strobes and poison and the output register.

``slc_wb``, 4,878 against 4,000: the 16 line addresses in flops for the
forwarding CAM and the entry state. The row comes from a ``make synth-slice
VARIANT=slc8`` run on the RTL with the two changes below, where the same run
on the RTL before them gave 4,940. The other units of the two runs, with
unchanged RTL, differ by up to 125 cells from mapping alone, so only this
row was updated.

- The 16 four-bit forward counters gave way to two generation flags per
  entry and one shared count (MSHRs and write-back entries, Forward
  generations). It costs no figure. An entry that took a forward can free
  a little later, waiting for forwards of other entries.
- The memory beat register now also holds the line of its beat (34 flops),
  so that ``wb_ready_i`` only loads registers and no longer reaches the line
  buffer address (MSHRs and write-back entries, Read port).

``slc_data_array``, 6,661 against 6,000: the read AND-OR over 16 macro parts
of 288 bits (about 2,900 cells), four SECDED decoders and their encoders
(about 1,800), 368 flops and about 600 buffers. The parts follow from the
2048-row macros, and the four decoders from the 32 B per cycle of the slice.

``slc_slice_rsp``, 6,085 against 5,500: the four response heads of 270 bits,
which the latency and bandwidth figures need (design review A2).

``slc_slice_err``, 853 against 500: the error event queues, unchanged in
this pass.

Layout
------

The slice (about 75,000 cells of logic) and the top level without slices
are too large to lay out whole on a 24 GB machine, so ``make pnr`` lays out
each variant unit by unit, every unit at its full size and with the
parameters that ``slc_top`` gives it in that variant. The runs use the
OpenROAD flow scripts on ASAP7 at 600 MHz (1667 ps), with the slow (``WC``)
and fast (``BC``) corners timed together.

==========  ======================  ========================================  ====================  ====================
Block       Top module              Contents                                  Parameters (slc2)     Parameters (slc8)
==========  ======================  ========================================  ====================  ====================
data        ``slc_data``            sequencer, write data buffer, four banks  ``NUM_PORTS`` 2,      ``NUM_PORTS`` 4,
                                    of 32 ``fakeram7_2048x39``                ``WDB_LINES`` 8       ``WDB_LINES`` 16
mshr        ``slc_mshr``            MSHRs with their line buffer              ``NUM_PORTS`` 2,      ``NUM_PORTS`` 4,
                                                                              ``SLICE_BITS`` 1      ``SLICE_BITS`` 3
wb          ``slc_wb``              write-back entries and line buffers       ``SLICE_BITS`` 1      ``SLICE_BITS`` 3
tagpipe     ``slc_tagpipe``         tag pipeline with replay queue,           as the slice          as the slice
                                    exclusive monitor, tag and PLRU macros
glue        ``slc_slice_glue``      ``slc_maint``, ``slc_slice_req``,         ``NUM_PORTS`` 2       ``NUM_PORTS`` 4
                                    ``slc_slice_rsp``, ``slc_slice_ack``,
                                    ``slc_slice_err``
port        ``slc_port``            one request port (``PORT_INDEX`` 0)       ``DATA_W`` 128        ``DATA_W`` 256
xbar        ``slc_xbar``            crossbar                                  2 ports, 2 slices     not a block
xbar_req    ``slc_xbar_req``        request switch of the crossbar: read      not a block           4 ports, 8 slices
                                    requests, write beats and their credits
xbar_rsp    ``slc_xbar_rsp``        response switch of the crossbar: read     not a block           4 ports, 8 slices
                                    responses and write acks
mem         ``slc_mem``             one memory port                           ``DATA_W`` 128,       ``DATA_W`` 256,
                                                                              2 slices              4 slices
part        ``slc_part_csr``        ``slc_part`` and ``slc_csr``              2 slices              8 slices
slice       ``slc_slice``           the slice assembled from the abstracts    as the slice          not configured
                                    of data, mshr, wb, tagpipe and glue
==========  ======================  ========================================  ====================  ====================

The slc8 crossbar maps to about 80,000 cells, twice what one run of the
flow takes on this machine, so it is checked and laid out in two parts along
its independent channels, each at full width: the request switch and the
response switch. ``slc_xbar`` is a thin wrapper around the two, and no
signal passes between them. With the landing registers of the split, the
request switch maps to 47,675 cells with 5,018 pins and the response switch
to 45,165 cells with 10,254 pins (``make pnr-check VARIANT=slc8
PNR_BLOCKS="xbar_req xbar_rsp"``). Each is still above 40,000 cells. The
pins set their dies, at 8 pins per um of edge against the 9 that the slc2
crossbar placed: 160 x 160 um for the request switch and 320 x 320 um for
the response switch. Neither has been placed yet. The slc2 crossbar
(18,217 cells with the landings) stays one block. Every block takes a different parameter set in slc8, so no block is
shared between the variants. ``syn/slice_params.mk`` holds the values of both
variants for the layout and for ``make synth-slice``. The request ports of a
variant differ only in ``PORT_INDEX``, so port 0 stands for all of them.

The slice glue is an RTL module of its own, ``slc_slice_glue``, which
``slc_slice`` instantiates beside its four other units, so the assembled
slice is ``slc_slice`` itself and places exactly the blocks that were laid
out. One wrapper exists for the layout only and lives in
``syn/pnr/wrap/``: ``slc_part_csr`` holds the partition tables and the
registers, which ``slc_top`` connects directly.

Configuration
~~~~~~~~~~~~~

``syn/pnr/unit.mk`` is the one configuration and ``syn/pnr/unit.sdc`` the
one SDC. A block's own ``syn/pnr/<block>_<variant>/config.mk`` gives only
its die, as an area (``DIE_AREA``, with a 2 um core margin) or as a
utilization, and its macro placement. The shared settings are:

- Flat synthesis with the slang front end and ``-noabc``, as in
  ``make synth``.
- Macros placed by Tcl (``MACRO_PLACEMENT_TCL``) before the macro placer,
  which then finds no unfixed macro. ``syn/pnr/macros.tcl`` stacks macros
  in columns and pairs the columns so that their pin edges face each other
  across a 12 um channel, while the pairs stand back to back. Macros in a
  column abut, and origins sit on the 48 nm M4 track grid where the pins
  land. A macro narrower than its column keeps to the back edge, so the
  difference widens the pin channel. Rows stop 3 um from every macro, so a
  channel keeps 6 um of rows and no space between two macros is left
  without rows. Blocks with a few small arrays use
  ``syn/pnr/edge_macros.tcl``, which stacks them from the left edge of the
  core.
- ``syn/pnr/macro_channels.tcl`` reads a floorplan database in OpenROAD and
  stops on any gap between two facing macros that no row reaches into. A
  gap below one row height, left where a macro edge is off the grid, counts
  as abutting.
- A block power grid (``pdn_block.tcl``) with M1 and M2 rails, M5 stripes at
  2.976 um, an M4 and M5 ring and the M5 shapes as pins, and a macro grid
  that straps the macros' M4 rails to M5. The macro grid has no halo,
  because its earlier 2 um halo cleared the M4 ring beside every macro
  placed 1 um inside the core edge. The rows keep 3 um from the macros
  anyway. ``pdn_check.tcl`` stops the floorplan when a macro is unplaced or
  a supply is not connected everywhere, and writes the result of
  ``check_power_grid`` to ``2_4_pdn_check.rpt``, with the unconnected shapes
  in ``2_4_pdn_VDD.rpt`` and ``2_4_pdn_VSS.rpt``.
- After the final report, ``corners.tcl`` times the routed block once per
  corner (``6_corners.rpt``), gives the worst hold slack at an output port
  per corner (``6_output_hold.rpt``) and counts the signal nets without a
  wire (``6_routed.rpt``).

The data unit's macros are placed by ``syn/pnr/data_<variant>/macros.tcl``,
which is the same in both variants. Each bank is one group of two rows of
sixteen macros (two parts side by side in each row), 422 x 333 um, and the
four groups fill the corners of a 900 x 720 um die. The unit's logic, its
access and read registers and the write data buffer macros share the 50 um
cross between the groups and the rows of the channels inside the groups.
The write data buffer macros stand back to back with the two left groups,
half of them below the cross and half above it. As one column across the
cross they closed the line of macros along the edge of the left groups from
the bottom of the die to the top. No rail crossed that line, no stripe
lands on both sides of it and the macro halos had cut the ring at the
corners, so the grid of each supply fell into two halves and the check
reported every shape right of x = 424.6 um, the M1 rails first. The rows of
the cross now join the halves, and the ring joins them as well.

Port budgets
~~~~~~~~~~~~

Every port except ``clk_i`` gets a maximum and a minimum delay from
``syn/pnr/unit.sdc``. The SDC stops with an error when a port falls in no
group or a group names no port, so a port added to a unit cannot go untimed.

The delays count from the clock's arrival at one flop of the unit, because
the flops on the far side of a port hang on a clock tree of the same depth.
The arrival follows the tree at each corner. A virtual clock with a fixed
latency did not, and with the slow corner's latency on it every flop output
failed hold at the fast corner. A block with no flop of its own keeps a
virtual clock with a 250 ps latency.

The maximum delays come from the slc2 slice floorplan. The data unit lies
along the bottom, the MSHRs, the tag pipeline and the write-backs side by
side above it, and the glue above the tag pipeline at the crossbar side.
Every channel between blocks has a source time, the time after the clock
edge at which the sender's output is valid at its pin, and a wire. The
receiver's input delay is the source time plus the wire, and the sender's
output delay is the period less the source time, which leaves the wire and
the logic behind it in the receiver. The two blocks of a channel use the
same source time, so their runs check exactly the two halves of the
assembled path. Each group of ports names its source and the regions its
wire crosses.

==========================  ==========  ===============================================
Source or wire              Budget      Reason
==========================  ==========  ===============================================
flop output                 200 ps      an asynchronous-reset flop, its inverter and
                                        the output buffer (167 ps on the routed slc2
                                        MSHRs), and 33 ps for a launch leaf that is
                                        late against the reference leaf
RAM macro read and select   600 ps      data unit ``wr_o``, write-back ``rsp_o``
near wire                   150 ps      regions that share an edge or a corner
far wire                    450 ps      glue to data unit, across the tag pipeline
top-level wire              600 ps      a top-level block to its slice region (430 um)
glue to MSHRs               300 ps      pins 204 um apart on the slice floorplan
glue to write-backs         670 ps      pins 475 um apart on the slice floorplan
reset stage                 50 ps       stage flop next to the block
AXI and APB far side        555 ps      a third of the period, since the system around
                                        the cache is not laid out here
==========================  ==========  ===============================================

Every output between blocks leaves a flop, with at most a gate or a 2:1
select by a registered signal after it, so it is budgeted as a flop output.
The two outputs that are read straight from a RAM macro have the macro's
time. The slc8 units come out within 10 um of their slc2 size, so the same
SDC serves both variants.

The flop figure was 165 ps until the routed wb, mem, xbar and MSHR blocks
of slc2 missed on their outputs by 0.5 to 69 ps. ASAP7 has its
asynchronous-reset flop only with an inverted output and one drive
strength, so that flop, its inverter and the output buffer alone take about
167 ps, and the clock trees of the routed blocks showed 26 to 84 ps of
skew. The larger figure moves 35 ps from every receiving input to its
sender and leaves each assembled path as it was.

The minimum input delay (15 ps) stands for a flop at the fast corner with no
wire. An output may feed a flop right at the receiving pin, so it must stay
stable after the edge for that flop's hold time (about 15 ps at the fast
corner) and the skew between the two units' trees (25 ps). SDC counts that
time as a negative minimum output delay, so every output has -40 ps, and
hold repair pads an output that changes sooner. Inputs are driven by a
``BUFx2``.

Boundary check
~~~~~~~~~~~~~~

``make pnr-check VARIANT=slc2`` checks every layout block of the variant
before placement: data, mshr, wb, tagpipe, glue, port, xbar, mem and part,
with xbar_req and xbar_rsp in place of xbar for slc8 (``PNR_BLOCKS`` selects
blocks). For each block, ``syn/pnr.sh`` runs the flow's synthesis in the
block's layout folder and then ``syn/pnr/boundary.tcl`` in OpenSTA on the
netlist (``1_2_yosys.v``), with the WC libraries and the unit SDC. A block
passes when:

- no input reaches an output within the cycle, whether the path is timed
  or not (``clk_i`` is not counted);
- no setup slack is negative against the port budgets at WC, and some path
  is timed at all.

Recovery and removal checks are left out, as in ``syn/sta.sh``, because the
reset nets are not buffered before placement. Every ``make pnr`` run checks
its block the same way after synthesis and goes on to the layout whatever
the result.

Each block writes ``reports/asap7/<block>_<variant>/base/boundary.rpt`` in
its folder. It gives the number of output bits that an input reaches, one
line per input and output bus pair with the bits reached and the worst
slack, one line per failing start and endpoint pair, and the worst setup
slack. A failed synthesis, an OpenSTA error (a port in no group among them),
a missing report or a line that the report script cannot parse fails the
block. The check step goes on to the next block after a failure and ends
with the table of ``syn/pnr_report.py --boundary`` for every block it ran,
followed by the failing paths.

We ran ``make pnr-check VARIANT=slc2`` on the RTL of commit c55c06e, before
the block boundary changes. Only the memory port passes. Slack is in ps.

=======  ==========  ===========  ==============================================================
Block    In-out      Worst setup  Failing paths
         bits
=======  ==========  ===========  ==============================================================
data     10          -730.4       ``rsp_room_i``, ``rsp_hold_i``, ``commit_i``, ``wr_ready_i``
                                  and ``merge_ready_i`` to ``rsp_reserve_o``, ``inst_rd_valid_o``,
                                  ``inst_rd_mshr_o`` and ``idle_o``, the select register through
                                  the decode to ``rsp_o`` and ``wr_o`` (-417.0)
mshr     33          -396.2       mark RAM to ``mshr_marked_o``, ``commit_i`` to
                                  ``install_o``, ``free_valid_o`` and ``free_index_o`` (-271.8),
                                  the CAM lookups to ``cam_o`` and ``merge_valid_i`` to
                                  ``inst_rd_ready_o`` (met, but input to output)
wb       43          -369.7       ``commit_i`` to the free index, ``freed_o`` and ``spare_o``,
                                  the keep inputs to ``spare_o``, ``rsp_ready_i`` to the line
                                  buffer read address (-118.7), the CAM lookup to ``cam_o`` (met)
tagpipe  4           -691.5       every input of the T0 arbitration to ``req_ready_o``,
                                  ``maint_ready_o``, ``install_ready_o`` and ``rcw_ready_o``,
                                  ``keep_replay_valid_o`` (-303.3), ``launch_o`` (-136.2),
                                  ``commit_o`` from the field table (-77.6)
glue     317         -934.1       the three response valids and payloads to ``wb_rsp_ready_o``
                                  and ``mshr_rsp_ready_o``, ``commit_i`` to ``maint_o``
                                  (-204.4), the write beats to ``wdb_o`` and the releases to
                                  ``wr_credit_o`` (met)
port     0           -138.8       ``rd_rsp_i`` into the read return buffer's head registers
xbar     10          -944.5       ``slice_rsp_valid_i`` and ``slice_ack_valid_i`` to their
                                  readies, ``port_wr_valid_i`` to ``port_wr_ready_o`` (-541.6)
mem      0           +41.0        none
part     1           +20.6        ``psel_i`` and ``penable_i`` to ``pslverr_o`` (met)
=======  ==========  ===========  ==============================================================

With the block boundaries registered and the 200 ps flop figure, we ran
``make pnr-check VARIANT=slc2`` on commit 40abe08 and ``make pnr-check
VARIANT=slc8`` on commit cf0fa1c, and the tag pipeline of both variants again
on commit 35fab45, after a new request could follow a walk step of its set
(``PNR_BLOCKS=tagpipe``). Every block of
both variants passes, and no input reaches an output of its block within the
cycle. Slack is the worst setup slack at WC against the port budgets, in ps,
and cells are those of the block's synthesis. The same RTL with the 165 ps
figure (commit 3ccd75c) had its worst slack on flop outputs, 14.8 ps to
57.2 ps.

==========  ===========  ===========  ===========  ===========
Block       slc2 cells   slc2 slack   slc8 cells   slc8 slack
==========  ===========  ===========  ===========  ===========
data        26,094       +67.8        26,239       +67.9
mshr        17,529       +65.4        17,223       +66.8
wb          4,832        +74.5        4,708        +74.5
tagpipe     29,023       +64.9        32,794       +59.2
glue        11,904       +61.3        14,654       +51.6
port        29,984       +81.6        32,419       +86.2
xbar        14,853       +78.0
xbar_req                              33,914       +78.0
xbar_rsp                              32,729       +78.0
mem         18,641       +82.5        36,032       +82.5
part        13,942       +54.1        22,557       +52.6
==========  ===========  ===========  ===========  ===========

The layout of the tag pipeline below ran before it was split into more
files and before the waits behind a walk step, so it is not that of this
netlist.

The slc8 crossbar is checked and laid out as its request and response
switches, each at full width. Both are now under 40,000 cells, after the
arbiters took their winner's payload with an and-or over the one-hot grant
instead of a select by the grant index.

Flow
~~~~

``syn/pnr.sh`` expands the block's file list as the synthesis script does,
adds the wrapper files, runs the flow to the step asked for with 3 cores
(``NUM_CORES``), writes the abstract (``<top>.lef``, ``<top>_WC.lib``,
``<top>_BC.lib``) and prints the block's line of the report. Results go to
``build/pnr/<block>_<variant>/``. The slice is run only when the abstract
and GDS of all five slice units exist. It places the units as macros in
the floorplan above with 20 um channels between them, straps their M5 pins
from M6 (``pdn_slice.tcl``) and times the wires between them against the
same budgets at its own ports.

Make targets
~~~~~~~~~~~~

===================================================  =====================================================
Target                                               What it does
===================================================  =====================================================
``make pnr VARIANT=slc2``                            every block of the variant in the order data, mshr,
                                                     wb, xbar, mem, port, part, tagpipe, glue, then the
                                                     assembled slice
``make pnr VARIANT=slc2 PNR_BLOCKS="data mshr"``     the blocks named
``make pnr VARIANT=slc2 PNR_STEP=place``             stops after a step (``synth``, ``floorplan``,
                                                     ``place``, ``cts``, ``grt``, ``route`` or ``finish``)
``make pnr-check VARIANT=slc2``                      synthesis and boundary check of every block of the
                                                     variant, without the slice
``make pnr-check VARIANT=slc8 PNR_BLOCKS=xbar_req``  the blocks named
``python3 syn/pnr_report.py build/pnr``              the table of every checked or laid-out block
``make gate VARIANT=slc2``                           gate-level run of the slice netlist in the top-level
                                                     testbench
``make gate VARIANT=slc2 GATE_BLOCK=port``           reset from X on the routed netlist of one block
===================================================  =====================================================

The report
~~~~~~~~~~

``syn/pnr_report.py`` reads the reports of every block under
``build/pnr/`` (or of the blocks named) and prints one table. The boundary
columns give the output bits that an input reaches, the worst setup slack
before placement and whether the block passes the check. The layout columns
give the cells, macros and design area, the worst setup and hold slack at
each corner, the number of DRC violations left by the detailed router,
whether every net is routed and whether both supplies are connected. The assembled slice has no boundary check of
its own. The script fails, naming the file, on a missing report, a missing
section or a line it cannot parse, and a block without a boundary report
fails. With ``--check`` it also fails on a block that does not pass: a
block passes when it passes the boundary check, both supplies are
connected, every net is routed, the router reports no DRC violation, and
setup and hold slack are not negative
at either corner after routing with propagated clocks. ``--boundary``
prints and judges the boundary columns only, with the failing paths.

Gate-level run
~~~~~~~~~~~~~~

``make gate VARIANT=slc2`` runs ``dv/gate/gate.sh`` on the slice netlist in
three steps. Icarus first takes the netlist alone from X through reset, and
then Verilator runs the smoke test (``+test=smoke``) and one random test
(``+test=random_mix``) in the top-level testbench with seed 11, or ``SEED``.
The netlist is the one ``make synth-slice`` writes for the variant
(``build/syn/synth_<variant>/results/asap7/slc_slice/base/1_2_yosys.v``).
When it is missing or older than a file of the slice RTL, the script says so
and runs that synthesis itself, and a failed synthesis fails the run.
Synthesis keeps the slice units as modules, and the script edits the
netlist as the one module ``slc_slice``, so it flattens a copy with Yosys
into ``build/gate/<variant>/synth/slc_slice.v``. The layout assembles the
slice from unit abstracts and writes no flat slice netlist. Another netlist
can be named with ``GATE_NETLIST`` or as the second argument of the script,
and ``dv/gate/write_netlist.tcl`` writes one from a layout database with
OpenROAD. A named netlist that does not exist fails the run.
The script prints the path of the netlist and the first 12 digits of its MD5
sum, and one ``PASS`` or ``FAIL`` line per check and test.

The netlist has no parameters, so the script adds the slice's three
parameters to it, with a check that stops the run when the instance asks for
another variant than the netlist was built for. Builds and logs go to
``build/gate/<variant>/<netlist>/``, named after the netlist file.
``GATE_TESTS`` selects among ``reset_x``, ``smoke`` and ``random_mix``, and
the script prints a line for each one it does not run.

Reset from X
^^^^^^^^^^^^

``dv/gate/tb_gate_reset.sv`` holds the slice netlist alone. Icarus
(``iverilog -g2012``) reads it with the PDK's own cell models, RVT at the
typical corner (the AO, OA, INVBUF and SIMPLE files and
``asap7sc7p5t_SEQ_RVT_TT_220101.v``), whose flops are UDPs, and with the RAM
macro models of ``dv/gate/slc_gate_macros.sv``. Every flop and every macro
word starts at X, and only the reset can make a flop known.

- The clock runs from the start and ``rst_ni`` is low for 5 cycles. Every
  other input stays idle for the whole run: no read request, write beat,
  fill beat or write-back acknowledge, no flush start, every ready high,
  slice index 0, WALK_CFG at its reset value of 0, and the partition tables
  as ``slc_part`` leaves them after reset (every way, no decay, EPOCH_LOG2 12,
  epochs, armed flags and version 0).
- The control outputs below are sampled at the falling clock edge. None may
  be X or Z at 4, 16, 64, 256 and 512 cycles after the release of reset, in
  the cycle in which ``init_done_o`` rises, and 4, 64, 1,024 and 4,200 cycles
  after it, nor in any cycle from the fourth after the release to the end.
  The tag array initialization (Maintenance) runs in between, and the last
  check falls in the walker's second pass.
- ``init_done_o`` must rise within 3,000 cycles of the release.
- While nothing is asked of the slice, no credit, valid, error event, loss
  pulse or ``flush_busy_o`` may be high.

A payload output may be X beside a low valid and is not checked. The slice
has no interrupt output, because the interrupts are raised in ``slc_csr``.

=====================================================  ==========================================
Output                                                 Checked as
=====================================================  ==========================================
``rd_credit_o``, ``wr_credit_o``                       control, credit pulses
``rd_rsp_valid_o``, ``wr_ack_valid_o``                 control, valids
``fill_req_valid_o``, ``wb_valid_o``                   control, valids
``occ_evt_o``: ``install``, ``remove``, ``rd_hit``,    control, event pulses
``rd_miss``, ``inexact``
``err_evt_o.valid``                                    control, error event valid
``flush_busy_o``, ``init_done_o``                      control, flags
``walk_late_o``, ``pass_start_o``, ``err_lost_o``      control, pulses
``rd_rsp_o``, ``wr_ack_o``, ``fill_req_o``, ``wb_o``   payload
``occ_evt_o``: the four partition fields               payload
``err_evt_o``: kind, set, way, line, syndrome          payload
=====================================================  ==========================================

The set-up has three workarounds:

- The cell models have no delay. The script gives every flop output 10 ps in
  its Icarus copy of the netlist, because behind a clock tree of zero-delay
  buffers a flop on a longer branch would otherwise take the new value of a
  flop clocked before it.
- Icarus cannot read the named assignment pattern of ``PART_ENTRY_RESET``,
  so the bench is compiled with a copy of ``slc_pkg`` without that line and
  builds the reset table entry itself.
- Icarus reports ``sorry: ifnone with an edge-sensitive path is not
  supported`` for ``DFFASRHQNx1`` and ignores the timing checks of every
  cell, so the run checks logic values only.

To see that the check finds X, we ran a copy of the bench once with
``rst_ni`` held high from the start on the synthesized netlist. Every
control output except ``pass_start_o``, which is tied low in slc2, was X at
every check point, and ``init_done_o`` never rose.

Top-level tests
^^^^^^^^^^^^^^^

- Verilator builds the bench as ``make test`` does, with
  ``--x-initial unique`` and ``--x-assign unique``, and every run starts with
  ``+verilator+rand+reset+2``, so every flop of the netlist starts from a
  random value and only reset brings it to a known one.
- The combinational cells are the same ASAP7 models. Their files also hold
  the sequential primitives, which Verilator cannot read, so the script
  defines their include guards. The flops come from the flow's ``dff.v`` and
  from ``dv/gate/slc_gate_flops.v`` for ``DFFHQx4`` and ``DFFASRHQNx1``.
- ``dv/gate/slc_gate_macros.sv`` models the nine RAM macros with the pins of
  their Liberty views. A fakeram macro gives the word only in the cycle
  after a read and X in every other cycle, and a fakeregfile macro writes
  under its mask and gives the old word when a read meets a write to the
  same address.
- The bench's model learns every commit from a monitor bound into the RTL tag
  pipeline, which the netlist does not have. ``dv/gate/slc_gate_slice.sv``
  therefore runs the RTL slice (renamed ``slc_slice_rtl`` in a copy) beside
  the netlist on the same inputs. The netlist's outputs drive the design and
  the RTL slice's outputs are compared with them at every rising edge out of
  reset, the control outputs always and a payload when both valids are high.
  A difference is a test error that names the slice, the output and both
  values, and the model checks the RTL slice's commits.
- The bench's back doors into the slice RAMs (``tb_maint_tasks.svh``) name
  RTL instances that the netlist does not have. The script builds from a
  copy of that file without them, in which a back-door access stops the run.
  The smoke and random tests do not use them.

Unit netlists
^^^^^^^^^^^^^

``make gate VARIANT=slc2 GATE_BLOCK=port`` runs only the reset check from X,
on one block of ``make pnr``. The netlist is the block's routed netlist
(``build/pnr/<block>_<variant>/results/asap7/<block>_<variant>/base/6_final.v``)
or the file named by ``GATE_NETLIST``, and a missing one fails the run. The
block names are those of ``make pnr``, and the netlist must be one flat
module. ``dv/gate/tb_gate_unit.sv`` holds the unit alone. The script reads
the unit's ports from the netlist and writes their declarations, the
instance and the checks into ``gate_unit_ports.svh`` in the build folder.
Icarus reads it with the cell models, macro models and delayed flop outputs
of the slice run.

- ``rst_ni`` of a unit is driven by a stage of the top's reset tree. It is
  low from the start and is released 20 ps after the fifth rising edge, as
  that flop would release it, and the unit's own stage releases its logic
  one cycle later.
- Every input is 0 except every ready, which is high, and ``enable_i`` of
  the port and ``init_done_i`` of the part block, which rise 16 cycles
  after the release in place of the top's initialization flag.
- The valid, ready, credit, interrupt, busy and done outputs, and
  ``tables_o``, ``flush_o`` and ``walk_cfg_o`` of the part block, are
  control outputs. None may be X or Z at a falling edge from the first one
  after the release to 1,216 cycles later, and no valid or interrupt output
  may be high. The other outputs are payload. The bench counts the cycles
  in which one of them has an unknown bit but does not fail on them.

With ``rst_ni`` held high from the start, in a copy of the bench run once on
the port's synthesis netlist, ``bvalid_o``, ``rvalid_o``, ``rd_req_valid_o``
and ``wr_valid_o`` were X in every cycle and the run failed.

Results
^^^^^^^

The runs below are on the RTL of commit b9e104e with seed 11 and
``TEST_JOBS=2``. The slice netlists are those of ``make synth-slice`` (slc2
82,217 cells and slc8 87,419, each with its 217 macros), run with
``make gate VARIANT=slc2`` and ``VARIANT=slc8`` in two parts
(``GATE_TESTS=reset_x`` and ``GATE_TESTS="smoke random_mix"``). The MD5 sum
is that of the flattened file.

========  ===========================  ==============  ==========================================
Variant   Netlist                      Test            Result
========  ===========================  ==============  ==========================================
slc2      ``slc_slice.v``              ``reset_x``     passed, 13 of 13 checks in 5,233 cycles,
          (``d5d63224010f``)                           ``init_done_o`` at cycle 1,033, 180 s
\                                      ``smoke``       passed, 1,619 cycles, 3,166 trace
                                                       records, 1 s
\                                      ``random_mix``  passed, 7,097 cycles, 8,451 trace
                                                       records, 2 s
slc8      ``slc_slice.v``              ``reset_x``     passed, 13 of 13 checks in 5,233 cycles,
          (``a0d31c361940``)                           ``init_done_o`` at cycle 1,033, two
                                                       ``pass_start_o`` pulses, 150 s
\                                      ``smoke``       not run
\                                      ``random_mix``  not run
========  ===========================  ==============  ==========================================

In slc2 the netlists of both slices matched the RTL slice in every compare,
27,226 and 27,236 in ``smoke`` and 122,764 and 123,157 in ``random_mix``. The
Verilator bench took 2,177 s to build on a loaded machine. The slc8 build
had not finished, so ``smoke`` and ``random_mix`` have not run on the slc8
netlist.

The unit check ran on the slc2 port (``make gate VARIANT=slc2
GATE_BLOCK=port``), whose RTL is that of b9e104e. Besides the synthesis
netlist of its layout run, two netlists were written from copies of its
layout databases with ``dv/gate/write_netlist.tcl``: after the repair that
follows placement (``3_4_place_resized.odb``) and after clock tree synthesis
(``4_cts.odb``). Each of them ran from ``GATE_NETLIST``. In every run the
seven control outputs of the port were known in every cycle and its four
valids stayed low, while its payload outputs had an unknown bit in every
cycle.

==================================  ================  =====================================
Netlist                             MD5               Result
==================================  ================  =====================================
``1_2_yosys.v``                     ``a7affe489e11``  passed, 8 of 8 checks in 1,216 cycles
written from ``3_4_place_resized``  ``316261e872b6``  passed, 8 of 8 checks in 1,216 cycles
written from ``4_cts``              ``09481555334b``  passed, 8 of 8 checks in 1,216 cycles
==================================  ================  =====================================

The routed port netlist (``6_final.v``) had not been written, so the
default run of ``GATE_BLOCK=port`` has not been made, and no other block
has run.

Layout results
~~~~~~~~~~~~~~

With the 200 ps flop figure and the minimum output delay of -40 ps we laid
out these blocks with ``make pnr``, one ``PNR_BLOCKS`` entry at a time and
two at once. They ran on commit ef6bd15, whose RTL of these blocks is the
current one, and whose macro grid still had the 2 um halo that
Configuration explains (both supplies were connected in all three).
Cell counts include the macros and leave out fill and tap cells. Slack is
in ps, and the output hold column is the worst hold slack at an output port
at BC (``6_output_hold.rpt``).

=====  =======  ======  ======  ========  ========  ========  ========  ========  ==========  =====  ======
Block  Variant  Cells   Macros  Area um2  WC setup  WC hold   BC setup  BC hold   Output      DRC    Routed
                                                                                  hold (BC)
=====  =======  ======  ======  ========  ========  ========  ========  ========  ==========  =====  ======
xbar   slc2     17,462  0       3,220     +27.3     +40.6     +120.5    +17.6     +17.6       0      yes
wb     slc2     7,914   11      2,176     +8.5      +17.9     +112.8    +7.3      +17.9       0      yes
mem    slc2     20,224  3       3,633     +14.9     +47.9     +108.3    +8.8      +18.8       0      yes
=====  =======  ======  ======  ========  ========  ========  ========  ========  ==========  =====  ======

All three pass. ``part`` (slc8) and the glue (slc2) were started on commit
35fab45 with the current grid and were still in detailed routing when
these notes were written. Their last runs are those of commit cf0fa1c, with
the old minimum output delay. ``part`` passed there (28,858 cells, WC setup
+23.3 ps, hold +23.6 ps, BC setup +121.9 ps, hold +16.9 ps, routed, no DRC
violation), and ``make gate VARIANT=slc8 GATE_BLOCK=part`` passed on it.
The glue (18,461 cells, 14 macros) missed by -7.0 ps at WC setup on
``maint_valid_o``, whose flop also feeds the offer logic of ``slc_maint``,
with 63 ps of clock skew in the block (WC hold +40.0 ps, BC setup +92.0 ps,
hold +2.3 ps, routed, no DRC violation). A port copy of that flop, kept
apart in synthesis, would take the internal loads off the output.

The reset check from X passed on the routed slc2 crossbar, write-back unit
and memory port (``make gate VARIANT=slc2 GATE_BLOCK=xbar``, and ``wb`` and
``mem``), 8 of 8 checks in 1,216 cycles each.

The runs below used a minimum output delay of +20 ps, which lets every
output change up to 20 ps before the edge, so their hold figures leave the
outputs out.

On commit cf0fa1c two blocks did not reach the end, and neither has been
laid out again:

- ``tagpipe`` (slc2, before the split, 28,488 cells after synthesis,
  32,618 um2 at 36%) stopped in global routing with congestion
  (``GRT-0116``) after 67 minutes, with 30 overflows left on M4 to M6.
  After clock tree synthesis its worst WC setup slack was -379.6 ps, from
  ``tables_i`` through the T3 victim choice into the lookup record, and
  -55.2 ps from the T4 op register into the replay queue. The table input
  carries 800 ps of budget (the flop and the top-level wire) and about
  840 ps of logic before placement. Taking the partition tables into a
  register at the tag pipeline would cut that path, but the view of the
  tables would then lag one more cycle, which the commit order rule of the
  Test plan (Model rules) would have to allow. More room between the macro
  columns would remove the overflows. The current tag pipeline, split into
  more files and with the T2 and T3 waits behind a walk step, passes the
  boundary check with +64.9 ps in slc2 and +59.2 ps in slc8 (``make
  pnr-check VARIANT=slc2 PNR_BLOCKS=tagpipe``).
- ``data`` (slc2, 26,094 cells after synthesis, 443,694 um2 at 69%) was
  stopped after clock tree synthesis, to free the machine for the smaller
  blocks. Its worst WC setup slack there was -1,084.1 ps (-1,830.1 ps after
  placement), from the decode stage's select register through the syndrome
  tree, the correction and the poison flags to ``poison_o`` in the array,
  about 2.7 ns of logic and wire on its 900 x 720 um die. The power grid
  check found both supplies not connected, which the split write data buffer
  column has since repaired (Configuration). The decode stage has to be
  split once more, between the select and the correction, with the logic
  kept near the groups, which costs a cycle of read-hit latency unless the
  T4 launch wins it back.

The wb block of slc2 also ran on commit 6c1aeb8 with the 165 ps figure. It
missed by -22.0 ps at WC setup on ``cam_o``, a flop output, and passed
every other check (8,040 cells, 2,188 um2, WC hold +20.9 ps, BC setup
+80.2 ps, hold +12.4 ps, routed, no DRC violation). The runs below, with the
165 ps figure, are older.

On the registered block boundaries we laid out these blocks with ``make pnr``
(one ``PNR_BLOCKS`` entry at a time) and the unit SDC with the 165 ps flop
figure. ``part`` slc8 ran on commit 01cfdff (the registers' table copy held
inverted), ``mem`` slc2 on commit cb2ed23 (both flops of each port copy
kept), ``xbar`` and ``mshr`` slc2 on commit 3ccd75c, and ``part`` slc2 on commit a3ede7a,
before the table copy. Cell counts include the macros and leave out fill and
tap cells. Slack is in ps.

=====  =======  ======  ======  ========  ========  ========  ========  ========  =====  ======
Block  Variant  Cells   Macros  Area um2  WC setup  WC hold   BC setup  BC hold   DRC    Routed
=====  =======  ======  ======  ========  ========  ========  ========  ========  =====  ======
part   slc8     29,152  0       3,965     +3.9      +28.5     +93.5     +19.5     0      yes
part   slc2     17,378  0       2,388     +5.6      +26.0     +90.7     +17.2     0      yes
mem    slc2     20,259  3       3,635     -0.5      +30.1     +81.6     +14.0     0      yes
xbar   slc2     16,577  0       3,152     -0.9      +33.1     +88.7     +17.1     0      yes
mshr   slc2     21,984  10      5,327     -69.0     +18.4     +35.8     -2.1      0      yes
=====  =======  ======  ======  ========  ========  ========  ========  ========  =====  ======

The memory port's miss is on ``fill_o``, whose flops also feed logic inside
the block, and the crossbar's on the port copy of an ack ready, where the
flop and its output buffer took 0.9 ps over the 165 ps figure. Its run
before the kept copies (commit a3ede7a) missed by -4.3 ps on the same
output. ``mshr`` slc2 (commit 3ccd75c) misses on ``err_evt_o``, whose
flop hangs on a clock leaf about 70 ps later than the port reference, and
at BC hold by 2.1 ps into its target RAM.

The runs below are older.

The figures below were measured with ``make pnr VARIANT=slc2`` (one
``PNR_BLOCKS`` entry at a time) on the RTL of commit 7953d3b, which still
has the old data array with its central access flops. The data unit ran
with the SDC of commit 326be20 and the other blocks with that of 7a6a925,
which adds only the group of the assembled slice. Cell counts leave out fill and tap cells and include the
macros.

=====  =======  =====  ======  ========  ========  ========  ========  ========  =====  ======
Block  Variant  Cells  Macros  Area um2  WC setup  WC hold   BC setup  BC hold   DRC    Routed
=====  =======  =====  ======  ========  ========  ========  ========  ========  =====  ======
wb     slc2     7,241  11      2,123     -219.2    20.1      31.4      -18.3     0      yes
=====  =======  =====  ======  ========  ========  ========  ========  ========  =====  ======

The write-back unit routed with no DRC violation in about 25 minutes on a
die sized for 35% utilization. It does not pass. Its worst setup path starts
at ``wb_ready_i``, which the memory port drives through logic, so its input
delay is 500 ps of source time and 600 ps of top-level wire. The wire leaves
too little for the read address of the write-back line buffer behind it. The
BC hold violations (worst -18.3 ps, total -3,605 ps) were not traced. Note
that the 200 ps source latency of ``clk_io`` is the slow corner's insertion
delay, so at the fast corner the minimum delays are off by the difference
between the two trees, which a per-corner latency would remove.

The send path has since been changed so that ``wb_ready_i`` only loads
registers (MSHRs and write-back entries, Read port). The wb block was not
laid out again.

Data unit
^^^^^^^^^

The slc2 data unit (11,740 cells and 136 macros after synthesis, 443,215
um2 at 69% of its 900 x 720 um die) passed global and detailed placement
with its bank groups placed as described under Configuration. No repeater
was left off the rows (``DPL-0036`` did not occur). After detailed placement
the worst setup slack was -3,382 ps at the slow corner, and the run was
still in clock tree synthesis when these notes were written. Its power grid
check reported both supplies as not connected, for the reason given under
Configuration. Both are connected now.

The wire delays were read from the placed block (``3_place.odb``) with
``syn/pnr/data_wires.tcl`` in the flow's timing shell
(``make ... open_3_place.odb GUI_TIMING=1``), at the slow corner. For each
bank group the macro farthest from the die centre (about 710 um away along
the axes) was taken.

=====  ===================  ===================  ==================  ===================
Group  Macro output to      Macro output to      Clock to the write  Access flop to the
       first select gate    decoder input        data register       farthest macro
=====  ===================  ===================  ==================  ===================
0      544 ps               1,041 ps             3,607 ps            1,273 ps
1      695 ps               1,376 ps             3,906 ps            1,292 ps
2      456 ps               1,166 ps             3,732 ps            1,689 ps
3      394 ps               1,207 ps             3,715 ps            1,305 ps
=====  ===================  ===================  ==================  ===================

The first column is the repeater chain from the macro's read pin to the
first gate of the read select, and the second adds the 16-part select. The
macro's own access time (218 ps) comes before both. In group 1 the SECDED
syndrome tree that follows took a further 528 ps, and the correction, flag
and write merge logic behind it brought the path to 4,712 ps at the
``u_write`` register in the resized placement (``3_4_place_resized.odb``).

These figures settle the data array's new design:

- The access registers must move to the groups. Wire alone from the central
  access flops to the farthest macro takes 1,273 to 1,689 ps, which with the
  flop and the macro's 50 ps setup is a cycle or more.
- The decode needs its own stage. With the group read registers at the
  groups, the central cycle starts at a group register, crosses the wire
  from the group to the centre and passes the 4:1 select, the syndrome tree
  (528 ps on its own) and the correction. In the placed block the wire from
  the groups to the centre is 400 to 700 ps of repeaters and the select
  levels after it take another 500 to 800 ps, so select and decode cannot
  share one cycle after the wire. The read-hit latency then becomes 16
  cycles, as the plan provides.

We then placed the data unit with the bank groups and the T4 launch, before
the decode stage was added (``make pnr VARIANT=slc2 PNR_BLOCKS=data
PNR_STEP=place`` on commit d6aa5cb, same die and group placement), and read
its worst paths at the slow corner from ``3_place.odb`` with the flow's
``run`` target. Placement passed in 34 minutes.

- From a group read register the 4:1 select is done after about 650 ps,
  with the wire to the centre. The decode stage therefore ends there, in the
  select register, with more than half the cycle to spare.
- Behind the select, the syndrome tree, the correction, the poison flags and
  the byte merge take about 3,000 ps to the write stage register
  (``u_write``, slack -2,068 ps for group 0 to -1,978 ps for group 2) and
  to the response output (slack -2,378 to -2,442 ps). The decode stage takes
  the select out of that cycle, but S1 still holds about 1.4 ns too much in
  this floorplan.
- Into the groups the access registers miss by 2,029 to 2,162 ps. The worst
  path starts at ``rsp_hold_i`` and runs through the S0 issue decision and
  the hold select to the part row registers of every group, so the S0
  decision itself, not only its wire, crosses the die in that cycle.

So the bank groups and the decode stage are needed but do not close the
data unit. The S0 decision would have to be registered centrally before its
flight to the groups, and S1 split between the decode and the merge, each at
the cost of a cycle of read-hit latency unless a launch wins it back.

slc8 floorplans
^^^^^^^^^^^^^^^

Every slc8 block but the slice was run to the floorplan with ``make pnr
VARIANT=slc8 PNR_BLOCKS=<block> PNR_STEP=floorplan`` on the RTL of commit
b9e104e, and each macro placement was checked with
``syn/pnr/macro_channels.tcl`` on ``2_3_floorplan_tapcell.odb``. Cells are
counted after synthesis and include the macros. Utilization is the flow's
figure after the floorplan, macros included.

=======  ======  ======  =============  ===========  ================  ======================
Block    Cells   Macros  Die um         Utilization  Rowless channels  Supplies connected
=======  ======  ======  =============  ===========  ================  ======================
data     22,014  136     900 x 720      68%          0                 both
mshr     16,351  10      140 x 140      25%          0                 both
wb       4,986   11      77.7 x 77.7    36%          0                 both
tagpipe  29,733  46      305.4 x 305.4  35%          0                 both
glue     10,295  14      102.3 x 102.3  41%          0                 both
port     31,292  12      131.4 x 131.4  41%          0                 both
xbar     80,162  0       162.1 x 162.1  40%                            both
mem      33,443  0       111.8 x 111.8  40%                            both
part     22,787  0       96.4 x 96.4    42%                            both
=======  ======  ======  =============  ===========  ================  ======================

The data unit and the MSHRs keep their slc2 dies and macro placements,
because they hold the same macros and about the same logic as in slc2
(20,728 and 16,342 cells, from the same runs with ``VARIANT=slc2``). The
other blocks are sized by utilization, as in slc2, and the wb, tagpipe and
glue dies come out within 7 um of their slc2 size (78.2, 304.0 and
95.6 um).

The channel check first found gaps without rows in three slc2 placements: a
5.35 um gap between the left bank groups of the data unit and the write
data buffer column, and 2.3 um notches behind a narrow macro in a wider
column in the tag pipeline and the glue. With the buffer column moved back
to back with the groups and narrow macros kept to the back of their
column, the slc2 data, mshr, tagpipe and glue floorplans were run again
and have none.

The power grid check first found the data unit's supplies and the slc8
glue's VSS not connected, and the table gives the result with the repaired
grid. In the glue the column pair between x = 23.5 and 40.2 um reached from
the bottom of the core to 1.8 um below its top, so no rail crossed it and
only the ring joined its two sides. The 2 um macro halos cut both rings
along the bottom, and at the top they cut the inner ring, which is VSS,
while the outer VDD ring passed above them. Without the halo the ring is
whole. We confirmed this on the floorplan of commit 4f74642 (102.3 um die).
On the current RTL the glue die is 111.2 um and its columns end more than
20 um below the top, so it is connected with either grid.

Second round of unit runs
^^^^^^^^^^^^^^^^^^^^^^^^^

The runs below are ``make pnr VARIANT=slc2 PNR_BLOCKS=<block>``, one block
at a time, on the RTL before the fill register, the write-back send path,
the merge stage and the two flush offer registers (commits b9e104e for the
port, 95bb29f for the crossbar, e61561b for the memory port and the tag
pipeline). Slack is at WC, in ps, from ``report_checks`` on the saved
database with placement or global routing parasitics.

=======  ================  ======  ============================================
Block    Last step done    Setup   Worst path
=======  ================  ======  ============================================
port     global route      -378    ``arsize_i`` through the burst split into
                                   the read issue queue
xbar     global route      -846    ``slice_rsp_valid_i`` through the response
                                   arbiter to ``slice_rsp_ready_o``
mem      global route      -107    ``fill_o`` and ``wb_ack_o``, flop outputs
tagpipe  placement         -749    T0 arbitration to ``req_ready_o`` and the
                                   other T0 readies
=======  ================  ======  ============================================

- The port and crossbar runs reached detailed routing and were stopped by
  the machine running out of memory, at 9.5 GB and 7.8 GB, while testbench
  builds ran beside them. The memory port and the tag pipeline were stopped
  before detailed routing for the same reason.
- The port ran with the far side of its AXI inputs given two thirds of the
  period, against the third that the SDC's comment states and that
  ``make synth`` uses (30%). The SDC now gives a third. The path is about
  1,000 ps of logic after the input, which a third leaves room for.
- The crossbar's first run stopped at pin placement, because its 3,372 pins
  did not fit around a die at 40% utilization. Its die is now sized at 30%.
  Hold was met (+4 ps) after repair. A ready decided from a valid of the
  same cycle cannot meet any budget once units are apart, so the response
  and ack readies need to come from flops. The request side has the same
  pattern from ``port_wr_valid_i`` to ``port_wr_ready_o``.
- The memory port's internal paths have +179 ps and its hold +18 ps. Its
  fill outputs left their flops at 407 ps (246 ps of clock tree, 120 ps
  clock to Q and a 40 ps output buffer) against the 300 ps that a 200 ps
  clock estimate and a 100 ps flop source time allowed. The SDC now uses
  250 ps and 160 ps, which leave 410 ps.
- The tag pipeline at placement also misses by 345 ps into the replay
  queue's offer register, by 310 ps into the T3 set words, and by 230 ps on
  the wide ``commit_o`` flop outputs. After clock tree synthesis its readies
  were at -1,082 ps.
- The MSHR unit's earlier runs, before the fill register: on a 110 x 110 um
  die it stopped in global routing with congestion (``GRT-0116``), and on
  140 x 140 um it reached -644 ps after global routing and ran out of
  memory (9.6 GB) in detailed routing.
- ``part`` with csr and the slice glue have not been run. No slc8 block
  was run past the floorplan, and the assembled slice was not run.

The chain from the memory port's fill valid through the MSHR ready to the
data sequencer is now cut by the fill register at the MSHRs, and the SDC
budgets the MSHR readies from it (``merge_ready_o`` leaves a flop, and
``inst_rd_ready_o`` passes the data unit's merge valid on). The MSHR,
write-back and data units have not been laid out on their changed RTL.
