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
period against the one clock, and with a minimum delay of 20 ps on inputs
and -40 ps on outputs. The reset input is excluded, because it is asserted
asynchronously and released through the reset synchronizer.

Both scripts also take a top module and a file list, so that a unit can be
checked alone.

Results
-------

The figures below come from the slow corner at 1667 ps, on commit 3ccd75c,
with the block boundaries registered in every unit. Cell counts include the
macros, and slack is in ps.

==================  =======  ============================================  ==================================
Run                 Commit   Result                                        Make target
==================  =======  ============================================  ==================================
slc8, whole design  3ccd75c  1,017,791 cells, worst slack +120, no         ``make synth VARIANT=slc8``
                             failing endpoint
slc2, whole design  3ccd75c  280,387 cells, worst slack +115, no failing   ``make synth VARIANT=slc2``
                             endpoint
slc8 slice          3ccd75c  97,883 cells (217 macros), worst slack +96,   ``make synth-slice VARIANT=slc8``
                             no failing endpoint
slc2 slice          3ccd75c  92,699 cells (217 macros), worst slack +88,   ``make synth-slice VARIANT=slc2``
                             no failing endpoint
==================  =======  ============================================  ==================================

The whole design synthesizes the slice once. A slc8 run takes about half an
hour and a slc2 run about a quarter of an hour on one core, and a slice alone
about ten minutes. The slice alone carries the 30% port delays of the SDC on
its own ports, so paths that start at its inputs are pessimistic against the
whole design, and its mapping differs from the slice inside the whole design
by a few thousand cells.

The flow's area-oriented mapping (``ABC_AREA = 1``) is not used. On an
earlier RTL it mapped the slc8 slice to 95,869 cells, against 88,581 with
the default mapping, and missed timing by 197 ps over 54 endpoints.

Slice area budget
-----------------

The slc8 slice maps to 97,883 cells with 217 macros (Results), so it holds
97,666 cells of logic against the requirement of under 60,000. The slc2
slice holds 92,482 cells of logic among its 92,699.

The registered block boundaries cost 8,730 cells of the slc8 slice, which
held 88,936 cells of logic before them (89,153 with its macros, commit
7154df5). Most of them are in the response queues' write-back landings
(3,125), the data unit and its array (4,433, less 1,165 saved in the bank
groups), the tag pipeline (1,140) and the request queues (1,022). The best
figure, 75,644 cells of logic (75,861 with 217 macros), was reached after
three passes of restructuring, from 168,197 cells with 191 macros, and
before the data array was split into bank groups.

The table gives the cells of each kept unit of the slc8 slice without its
kept children and without macros, and the budget of the architecture plan,
whose lines add up to 60,000 with no margin. Rows that name several modules
add up their kept modules. The tag pipeline is ``slc_tagpipe`` with
``slc_tagpipe_store``, ``slc_tagpipe_lookup``, ``slc_repl``,
``slc_tagpipe_decide``, ``slc_tagpipe_commit``, ``slc_tagpipe_setwr`` and
``slc_tagpipe_fields``. ``slc_mshr`` is counted with ``slc_mshr_cam``,
``slc_mshr_state``, ``slc_mshr_serve``, ``slc_mshr_install``,
``slc_mshr_fill_queue`` and ``slc_mshr_mark``, and ``slc_data`` with
``slc_data_seq``, ``slc_data_opq``, ``slc_data_info``, ``slc_data_write``
and ``slc_data_err``. The bank groups (``slc_data_group``, four instances)
have their own line, which the plan's budget does not cover.

======================  ======  ======  ==========================================================
Unit                    Cells   Budget  What it must hold
======================  ======  ======  ==========================================================
tag pipeline            23,342  17,000  three copies of the set, 16 syndromes, per-way tag, range
                                        and stamp tests, stage records, field table control,
                                        critical beats of the read slots
slc_replay               6,684   4,000  CAM on 16 line addresses, age order, wake, payload array
slc_excl                 1,582   1,500  eight reservations, all compared at T4
slc_mshr and parts      15,541   9,000  CAM on 24 line addresses, per-entry state, free index
slc_mshr_buf             3,441   3,000  merge of one beat with its strobes, one output register
slc_wb                   4,702   4,000  16 line addresses with a CAM for forwarding, entry state,
                                        the kept entry
slc_data and parts       9,956   6,000  op queue, strobe merge and stage registers of one beat,
                                        launch, G, D and M stage records
slc_data_array           6,208   6,000  data decoder and encoder, 4:1 select and its register
slc_data_group (four)   11,531          access registers, write word, part select and read
                                        register of each bank group
slc_slice_rsp            8,931   5,500  per-port response heads over one 1R1W array
slc_slice_ack              475     500  per-port ack heads, ack payload in a 1R1W array
slc_slice_err              793     500  error event queues
slc_maint                1,743   1,500  reset initialization, walker and flush engine
slc_slice_req            2,720   1,500  per-port read queues and write headers in 1R1W arrays
slc_slice                   17          glue and reset leaves
Total                   97,666  60,000
======================  ======  ======  ==========================================================

The plan estimated 1,300 to 2,200 cells for the bank groups. Each group
holds its own 288-bit write word and 288-bit read register, and most of its
other cells are the four-part read select and the load enables of those
registers.

Units over budget
~~~~~~~~~~~~~~~~~

The cell estimates below were taken from the ``synth_stat`` reports of the
slice before the bank groups and the registered boundaries, and the table
above gives each unit's present total.

Tag pipeline (budget 17,000):

- The three copies of the set (T3, T4 and the set write register, 1,728
  flops) with their loads (row choice, correction and hold at T3, hold at T4,
  new way at the set write) and their buffers, about 7,500 cells. Writing
  the set from the T4 register instead of its own copy would save about 1,700
  cells and cost the T4 slot behind every set write, about 1.6 tag slots per
  cycle with misses at memory rate and a restamping walker, which misses the
  walker deadline (design review A1). Looking up from the RAM outputs
  instead of a T3 copy would save about 2,000 cells and put SECDED, compare
  and victim choice behind the macro's 218 ps output in one cycle, which
  misses 1667 ps, or costs a stage and a cycle of read-hit latency, which
  is already at its 16-cycle limit.
- The 16 syndromes, about 1,600 cells. Forming them for eight ways per cycle
  would halve them and add a T3 cycle to every op, a cycle of read-hit
  latency and half the tag rate.
- The per-way range compares, about 1,500 cells. One comparator shared by
  the two bounds over two T3 cycles would save about 750 and double the T3
  time of every range flush step (design review A3).
- The per-way stamp test with the epoch view, about 1,800 cells. It is what
  the dead-first victim order and the walker's restamp need. Three mappings
  of the per-way select were measured (one-hot AND-OR, index mux, decoded
  stamp), and the one-hot AND-OR was kept.
- Release tracking of the hazard records (about 320 cells), the set holds
  of T0 (about 340), the T4 focus read (about 430) and the stage records.
- The flow's speed-oriented mapping. Buffers are about 11% of the tag
  pipeline's cells, and most 2:1 multiplexers map to two cells. The
  area-oriented mapping gives more cells and misses timing (Results).

``slc_excl`` (budget 1,500) holds eight reservations of 39 bits, all
compared in every cycle, because the check of an exclusive write, the entry
an exclusive read replaces and the entries a write clears read them at T4.
Fewer entries would break the eight reservations of the specification, and
an owner map on a macro would cost more silicon than the flops (design
review A6).

In ``slc_slice_req`` (budget 1,500) the held request register (71 bits)
serves the read bypass and the stall copy of the RAM word. Dropping the
bypass would add a cycle to read-hit latency.

``slc_replay`` (budget 4,000) holds the line CAM (16 x 31 bits, about 980
cells), the wake-up selects by which each entry picks one of 24 MSHR and 16
write-back release bits (about 1,100), 867 flops with about 800 write-enable
multiplexers for the line, wait and age bits, and the offered line select
(about 370). The low slice bits of each line (about 128 cells) could move to
the payload array only if T1 took them from the payload. The rest would need
fewer entries, and the plan asks for at least 16 so that hits keep flowing
past parked ops.

In ``slc_mshr`` and its parts (budget 9,000) each stored bit costs about
three cells with this mapping. The CAM's 840 stored bits (a 31-bit key and
the way for 24 entries) cost about 2,500 cells and its compares 744, and the
entry state holds 636 reset flops. The rest needs a change of structure. A
CAM on a partial key, confirmed from an array one cycle later, would hold a
miss that matches a partial key for that cycle at T2, and fewer entries
would cut the lines in flight below the 24 MSHRs per slice of the
requirements.

``slc_mshr_buf`` (budget 3,000) holds the merge of one beat with its strobes
and poison and the output register.

``slc_wb`` (budget 4,000) holds the 16 line addresses in flops for the
forwarding CAM and the entry state.

``slc_data_array`` (budget 6,000) holds four SECDED decoders and their
encoders (about 1,800 cells), the 4:1 select and the 368 flops of the
centre. The four decoders follow from the 32 B per cycle of the slice.

``slc_slice_rsp`` (budget 5,500) holds the four response heads of 270 bits,
which the latency and bandwidth figures need (design review A2).

``slc_slice_err`` (budget 500) holds the error event queues.

Layout
------

The slice and the top level without slices are too large to lay out whole
on a 24 GB machine, so ``make pnr`` lays out each variant unit by unit,
every unit at its full size and with the parameters that ``slc_top`` gives
it in that variant. The runs use the OpenROAD flow scripts on ASAP7 at
600 MHz (1667 ps), with the slow (``WC``) and fast (``BC``) corners timed
together.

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

One run of the flow takes about 40,000 cells on this machine, and the slc8
crossbar is larger, so it is checked and laid out in two parts along its
independent channels, each at full width: the request switch and the
response switch. ``slc_xbar`` is a thin wrapper around the two, and no
signal passes between them. Each part is under 40,000 cells (Boundary
check), because the arbiters take their winner's payload with an and-or
over the one-hot grant instead of a select by the grant index. The pins set
the dies of the two parts, at 8 pins per um of edge against the 9 that the
slc2 crossbar placed: 160 x 160 um for the request switch with its 5,018
pins and 320 x 320 um for the response switch with its 10,254. The slc2
crossbar stays one block, sized at 30% utilization so that its 3,372 pins
fit around the die.

Every block takes a different parameter set in slc8, so no block is shared
between the variants. ``syn/slice_params.mk`` holds the values of both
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
  because a halo clears the M4 ring beside every macro placed within about
  1 um of the core edge. The rows keep 3 um from the macros anyway.
  ``pdn_check.tcl`` stops the floorplan when a macro is unplaced or a supply
  is not connected everywhere, and writes the result of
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
half of them below the cross and half above it, so that the rows of the
cross join the two halves of each supply's grid. As one column across the
cross they would close the line of macros along the edge of the left groups
from the bottom of the die to the top. No rail crosses that line and no
stripe lands on both sides of it, so each grid would fall into two halves.

Port budgets
~~~~~~~~~~~~

Every port except ``clk_i`` gets a maximum and a minimum delay from
``syn/pnr/unit.sdc``. The SDC stops with an error when a port falls in no
group or a group names no port, so a port added to a unit cannot go untimed.

The delays count from the clock's arrival at one flop of the unit, because
the flops on the far side of a port hang on a clock tree of the same depth.
The arrival follows the tree at each corner. A virtual clock with a fixed
latency would not, and with the slow corner's latency on it every flop
output fails hold at the fast corner. A block with no flop of its own keeps a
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

The flop output budget is large because ASAP7 has its asynchronous-reset
flop only with an inverted output and one drive strength. The clock trees
of the routed slc2 blocks show 26 to 84 ps of skew.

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

Every block of both variants passes, and no input reaches an output of its
block within the cycle. Slack is the worst setup slack at WC against the
port budgets, in ps, and cells are those of the block's synthesis.

========  =======  =======  ======  ======  ==============================================
Block     Variant  Commit   Cells   Slack   Make target
========  =======  =======  ======  ======  ==============================================
data      slc2     5605e59  24,692  +64.8   ``make pnr-check VARIANT=slc2 PNR_BLOCKS=data``
data      slc8     5605e59  26,692  +65.8   ``make pnr-check VARIANT=slc8 PNR_BLOCKS=data``
mshr      slc2     3a7032d  17,453  +64.0   ``make pnr VARIANT=slc2 PNR_BLOCKS=mshr``
mshr      slc8     cf0fa1c  17,223  +66.8   ``make pnr-check VARIANT=slc8``
wb        slc2     3a7032d  4,832   +74.5   ``make pnr VARIANT=slc2 PNR_BLOCKS=wb``
wb        slc8     cf0fa1c  4,708   +74.5   ``make pnr-check VARIANT=slc8``
tagpipe   slc2     bab0605  28,895  +64.9   ``make pnr-check VARIANT=slc2 PNR_BLOCKS=tagpipe``
tagpipe   slc8     bab0605  33,320  +56.7   ``make pnr-check VARIANT=slc8 PNR_BLOCKS=tagpipe``
glue      slc2     3a7032d  12,710  +60.1   ``make pnr VARIANT=slc2 PNR_BLOCKS=glue``
glue      slc8     3a7032d  14,732  +56.4   ``make pnr-check VARIANT=slc8 PNR_BLOCKS=glue``
port      slc2     3a7032d  29,984  +81.6   ``make pnr VARIANT=slc2 PNR_BLOCKS=port``
port      slc8     cf0fa1c  32,419  +86.2   ``make pnr-check VARIANT=slc8``
xbar      slc2     40abe08  14,853  +78.0   ``make pnr-check VARIANT=slc2``
xbar_req  slc8     cf0fa1c  33,914  +78.0   ``make pnr-check VARIANT=slc8``
xbar_rsp  slc8     cf0fa1c  32,729  +78.0   ``make pnr-check VARIANT=slc8``
mem       slc2     3a7032d  18,641  +82.5   ``make pnr VARIANT=slc2 PNR_BLOCKS=mem``
mem       slc8     cf0fa1c  36,032  +82.5   ``make pnr-check VARIANT=slc8``
part      slc2     40abe08  13,942  +54.1   ``make pnr-check VARIANT=slc2``
part      slc8     4ae8ddc  22,557  +52.6   ``make pnr VARIANT=slc8 PNR_BLOCKS=part``
========  =======  =======  ======  ======  ==============================================

Flow
~~~~

``syn/pnr.sh`` expands the block's file list as the synthesis script does,
adds the wrapper files, runs the flow to the step asked for, writes the
abstract (``<top>.lef``, ``<top>_WC.lib``, ``<top>_BC.lib``) and prints the
block's line of the report. Results go to ``build/pnr/<block>_<variant>/``.
The units run one at a time on every core, the smallest first, because the
detailed router took 8.0 GB for the slc8 slice glue and 12.6 GB for the
slc8 memory port, and was stopped by the kernel for want of memory at
14.3 GB for the slc8 request switch and 15.3 GB for the slc8 tag pipeline,
each with other layouts beside it. ``PNR_JOBS=2`` runs two at once, each on its share of the
cores unless ``NUM_CORES`` is given, and needs about 32 GB. A block that fails is reported and the run
goes on with the others, and at the end the run fails and names every block
that did not pass, so one run judges the whole variant.

The slice runs after the units and only when the abstract, the slow-corner
Liberty view and the GDS of all five slice units exist. The flow's synthesis
cannot give parameters to a Liberty cell, so the script writes the slice
netlist itself with Yosys (``syn/pnr/slice_netlist.tcl``): the slice RTL is
read with the units as black boxes, their parameters are dropped so that
they match the abstracts by name, and the netlist must hold nothing but the
units, tie cells and the buffers of feedthroughs. The flow takes that
netlist (``SYNTH_NETLIST_FILES``), places the units from ``syn/pnr/slice.mk``
with 20 um channels between them, straps their M5 pins from M6
(``pdn_slice.tcl``) and times the wires between them against the same
budgets at its own ports. Both variants use the same slice settings, and the
die follows from the unit abstracts.

Make targets
~~~~~~~~~~~~

===================================================  =====================================================
Target                                               What it does
===================================================  =====================================================
``make pnr VARIANT=slc2``                            every block of the variant in the order wb, glue,
                                                     part, mem, xbar, port, mshr, tagpipe, data, then the
                                                     assembled slice
``make pnr VARIANT=slc2 PNR_BLOCKS="data mshr"``     the blocks named
``make pnr VARIANT=slc2 PNR_STEP=place``             stops after a step (``synth``, ``floorplan``,
                                                     ``place``, ``cts``, ``grt``, ``route`` or ``finish``)
``make pnr VARIANT=slc2 PNR_STEP=report``            times the routed blocks again and judges them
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

``syn/pnr_report.py`` reads the reports of every block under ``build/pnr/``
(or of the blocks named) and prints one table. The boundary columns give the
output bits that an input reaches, the worst setup slack before placement
and whether the block passes the check. The layout columns give the cells,
macros and design area, the worst setup and hold slack at each corner, the
number of DRC violations left by the detailed router, whether every net is
routed and whether both supplies are connected. The assembled slice has no
boundary check of its own. The script fails, naming the file, on a missing
report, a missing section or a line it cannot parse, and a block without a
boundary report fails. With ``--check`` it also fails on a block that does
not pass: a block passes when it passes the boundary check, both supplies
are connected, every net is routed, the router reports no DRC violation, and
setup and hold slack are not negative at either corner after routing with
propagated clocks. ``--boundary`` prints and judges the boundary columns
only, with the failing paths.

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
  may be high. The glue's ``maint_valid_o`` is the one exception, because
  the initialization and the walker offer their steps from reset without a
  request. The other outputs are payload. The bench counts the cycles
  in which one of them has an unknown bit but does not fail on them.

With ``rst_ni`` held high from the start, in a copy of the bench run once on
the port's synthesis netlist, ``bvalid_o``, ``rvalid_o``, ``rd_req_valid_o``
and ``wr_valid_o`` were X in every cycle and the run failed.

Results
^^^^^^^

The slice runs used the slice netlists of ``make synth-slice``, with every
slice of the top-level testbench a netlist.

=======  =======  ============  ====================================================  ==========================
Variant  Commit   Netlist       Result                                                Make target
=======  =======  ============  ====================================================  ==========================
slc8     6c1aeb8  99,256 cells  13 of 13 reset checks from X, ``smoke`` and           ``make gate VARIANT=slc8``
                                ``random_mix`` passed with no output different from
                                the RTL slice
slc2     6c1aeb8  92,809 cells  13 of 13 reset checks from X, ``smoke`` and           ``make gate VARIANT=slc2``
                                ``random_mix`` passed with no output different from
                                the RTL slice
=======  =======  ============  ====================================================  ==========================

The Verilator bench took 3,327 s to build for slc8, beside two layouts, and
1,402 s for slc2.

The unit check ran with ``make gate VARIANT=<variant> GATE_BLOCK=<block>``.
The port ran from ``GATE_NETLIST`` on its synthesis netlist and on two
netlists that ``dv/gate/write_netlist.tcl`` wrote from copies of its layout
databases, after the repair that follows placement and after clock tree
synthesis.

=====  =======  =======  ==============================================  =======================================
Block  Variant  Commit   Netlist                                         Result
=====  =======  =======  ==============================================  =======================================
xbar   slc2     ef6bd15  routed (``6_final.v``)                          passed, 8 of 8 checks in 1,216 cycles
wb     slc2     3a7032d  routed (``6_final.v``)                          passed, 8 of 8 checks in 1,216 cycles
mem    slc2     3a7032d  routed (``6_final.v``)                          passed, 8 of 8 checks in 1,216 cycles
glue   slc2     3a7032d  routed (``6_final.v``)                          passed, 8 of 8 checks in 1,216 cycles
part   slc8     4ae8ddc  routed (``6_final.v``)                          passed, 8 of 8 checks in 1,216 cycles
port   slc2     b9e104e  ``1_2_yosys.v``, and written from               passed, 8 of 8 checks in 1,216 cycles
                         ``3_4_place_resized.odb`` and ``4_cts.odb``     on each
=====  =======  =======  ==============================================  =======================================

Layout results
~~~~~~~~~~~~~~

The slc8 blocks below ran on commit c77549c, whose RTL of these blocks is
the current one, with ``make pnr VARIANT=slc8 PNR_BLOCKS=<block>`` at 2 or
3 cores each and several layouts at once. Slack is in ps.

========  ======  ======  ========  ========  ========  ========  ========  =====  ==========================
Block     Cells   Macros  Area um2  WC setup  WC hold   BC setup  BC hold   DRC    Result
========  ======  ======  ========  ========  ========  ========  ========  =====  ==========================
mem       38,724  0       5,538     +32.3     +33.1     +122.4    +17.5     0      passes, 2 h 29 min routing
glue      23,100  14      5,337     -6.2      +31.9     +100.9    +3.7      0      misses at WC setup
========  ======  ======  ========  ========  ========  ========  ========  =====  ==========================

- ``glue`` misses by -6.2 ps (TNS -46.9 ps) on ``rd_rsp_o``, from a
  response flop (111 ps clock to output at WC) through two hold buffers and
  the output buffer, 215 ps against the 200 ps flop figure. It was already
  at -9.5 ps after clock tree synthesis, where the repair could not close
  setup, and at -5.5 ps after global routing. The hold buffers keep the
  output 20 ps past the -40 ps minimum delay at BC, so the window between
  the two budgets is about 30 ps wide at this flop.
- ``data`` (26,763 cells after synthesis with 136 macros, 900 x 720 um) was
  run to clock tree synthesis. Its worst WC setup slack was -1,771.2 ps
  after placement and -1,124.3 ps after clock tree synthesis (TNS
  -968,426.6 ps, 2,174 failing endpoints), from the group select register
  ``u_array.select_q`` through the buffer tree of its fanout, the 4:1 group
  select, the SECDED decode and the poison flags to the response code
  ``s1_resp`` in ``slc_data``. Placement inserted 7,799 buffers for slew and
  long wires. A ``make pnr`` run of commit 64adbe5, with the same RTL,
  went on to global routing and stopped there with congestion
  (``GRT-0116``, 1,101 overflows) after 7 h 54 min.
- A trial of ``mshr`` with a changed floorplan and a 20 ps setup repair
  margin, which this tree does not hold, ended at -3.7 ps WC setup.
- ``xbar_req`` and a trial of the tag pipeline with changed RTL were
  stopped by the kernel in detailed routing for want of memory. ``mshr``,
  ``tagpipe``, ``xbar_rsp``, ``port`` and the assembled slice were not run
  on this tree. The slice needs the abstract of the data unit.
- ``wb`` passed on commit 64adbe5, whose RTL of the block is the current
  one: 7,893 cells, 11 macros, 2,160 um2, WC setup +5.7 ps, WC hold
  +46.4 ps, BC setup +110.7 ps, BC hold +7.1 ps, no DRC violation, both
  supplies connected, in 36 minutes at 4 cores.

The slc2 runs below are older.

With the 200 ps flop figure and the minimum output delay of -40 ps we laid
out these blocks with ``make pnr VARIANT=<variant> PNR_BLOCKS=<block>``, two
at once. ``part`` ran on commit 4ae8ddc, the crossbar on ef6bd15 and the
others on 3a7032d, whose RTL of these blocks is the current one. The
crossbar's run still had the 2 um halo on the macro grid, which makes no
difference to a block without macros. Cell counts
include the macros and leave out fill and tap cells. Slack is in ps, and
the output hold column is the worst hold slack at an output port at BC
(``6_output_hold.rpt``). Every block listed is routed with no DRC violation
and has both supplies connected.

=====  =======  ======  ======  ========  ========  ========  ========  ========  ==========
Block  Variant  Cells   Macros  Area um2  WC setup  WC hold   BC setup  BC hold   Output
                                                                                  hold (BC)
=====  =======  ======  ======  ========  ========  ========  ========  ========  ==========
part   slc8     29,243  0       3,974     +10.4     +22.6     +115.2    +16.1     +19.5
glue   slc2     18,543  14      4,649     +7.3      +37.7     +109.3    +3.2      +17.9
wb     slc2     7,972   11      2,180     +6.4      +17.6     +112.8    +7.6      +17.4
mem    slc2     20,223  3       3,633     +14.3     +49.4     +107.8    +9.3      +18.7
xbar   slc2     17,462  0       3,220     +27.3     +40.6     +120.5    +17.6     +17.6
=====  =======  ======  ======  ========  ========  ========  ========  ========  ==========

These blocks pass. The glue's ``maint_valid_o`` leaves a port copy of its
flop, kept apart in synthesis, so that the offer logic of ``slc_maint`` does
not load the output.

Two more slc2 blocks ran on commit 3a7032d with the same constraints and
were stopped in detailed routing, to free the machine for the test runs.
Their figures are the flow's worst WC setup slack after global routing.

- ``mshr`` was at -29.8 ps (total -114.3 ps), on ``err_evt_o``. Synthesis
  merges the event's valid flop with the two kind bits, which equal the
  valid because the MSHRs raise only fill errors, so one flop drives three
  output pins through a placement buffer and an inverter. Driving the kind
  bits as constants would leave the flop one pin. Its run on commit 3ccd75c
  missed by -69.0 ps on the same output and by -2.1 ps at BC hold into its
  target RAM.
- ``port`` was at -1.7 ps (total -2.3 ps), inside the block, from the read
  reorder buffer's current valid to its next word register
  (``u_rd.u_rob``).

The slc2 tag pipeline ran on commit 05abeac, whose RTL is the current one,
with the same constraints, and missed:

- ``tagpipe`` (slc2, commit 05abeac, 29,313 cells after synthesis,
  32,700 um2 at 36%) stopped in global routing with congestion
  (``GRT-0116``) after 70 minutes, with 93 overflows left, 17 on M4 and 76
  on M6. After clock tree synthesis its worst WC setup slack was -324.9 ps
  (TNS -2,132.7 ps), from ``tables_i`` through the T3 lookup into the
  lookup record. The run of commit cf0fa1c stopped the same way, with 30
  overflows and -379.6 ps on the same path. The table input carries 800 ps
  of budget (the flop and the top-level wire) and about 840 ps of logic
  before placement. Taking the partition tables into a register at the tag
  pipeline would cut that path, but the view of the tables would then lag
  one more cycle, which the commit order rule of the Test plan (Model
  rules) would have to allow. More room between the macro columns would
  remove the overflows.

The blocks below were last laid out on older RTL or with older constraints
(``make pnr VARIANT=<variant> PNR_BLOCKS=<block>``). The runs of commits
cf0fa1c, 3ccd75c and a3ede7a had the old minimum output delay, which left
the outputs out of the hold check, and those of 3ccd75c and a3ede7a also the
old flop output figure of 165 ps. Cell counts include the macros and leave
out fill and tap cells.

=====  =======  =======  ======  ======  ========  ========  ========  ========  ========  =====  ======
Block  Variant  Commit   Cells   Macros  Area um2  WC setup  WC hold   BC setup  BC hold   DRC    Routed
=====  =======  =======  ======  ======  ========  ========  ========  ========  ========  =====  ======
part   slc2     a3ede7a  17,378  0       2,388     +5.6      +26.0     +90.7     +17.2     0      yes
=====  =======  =======  ======  ======  ========  ========  ========  ========  ========  =====  ======

- ``part`` (slc2) passed on the RTL before the slices' copy of the active
  table.
- ``data`` (slc2, commit cf0fa1c, 26,094 cells after synthesis,
  443,694 um2 at 69%) was not run past clock tree synthesis. Its worst WC
  setup slack there was -1,084.1 ps (-1,830.1 ps after placement), from the
  decode stage's select register through the syndrome tree, the correction
  and the poison flags to ``poison_o`` in the array, about 2.7 ns of logic
  and wire on its 900 x 720 um die. The decode stage has to be split once
  more, between the select and the correction, with the logic kept near
  the groups, which costs a cycle of read-hit latency unless the T4 launch
  wins it back. The power grid check of that run found both supplies not
  connected, which the split write data buffer column has repaired
  (Configuration).
- ``port`` (slc2) last passed on the RTL of commit 587c25a, before its
  outputs left registers, with the 160 ps flop figure and the old minimum
  output delay (32,480 cells, 12 macros, 6,542 um2, WC setup +23.3 ps, BC
  hold +0.6 ps, routed, no DRC violation).

The slc8 blocks other than ``part`` have not been laid out past the
floorplan, and the assembled slc2 slice has not been run, because it needs
the abstracts of all five slice units.

Data unit
^^^^^^^^^

The data array registers its accesses in four bank groups next to their
macros and decodes its reads in a stage of its own (Data array and slice
assembly, Bank groups). The wire delays below are the reason. They were
read at the slow corner from the slc2 data unit placed on commit 7953d3b
(``3_place.odb``), whose array still had its access flops at the centre,
with ``syn/pnr/data_wires.tcl`` in the flow's timing shell (``make ...
open_3_place.odb GUI_TIMING=1``). For each bank group the macro farthest
from the die centre (about 710 um away along the axes) was taken.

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

- The access registers sit at the groups, because wire alone from central
  access flops to the farthest macro takes 1,273 to 1,689 ps, which with
  the flop and the macro's 50 ps setup is a cycle or more.
- The decode has its own stage, because the wire from the groups to the
  centre is 400 to 700 ps of repeaters and the select levels after it take
  another 500 to 800 ps, so select and decode cannot share one cycle after
  the wire. The group read stage and the decode stage add two cycles of
  read-hit latency, and the T4 launch wins one back.

With the bank groups in place, before the decode stage was added (commit
d6aa5cb, ``make pnr VARIANT=slc2 PNR_BLOCKS=data PNR_STEP=place``), the
wire and the 4:1 select from a group read register were done after about
650 ps, so the decode stage ends in the select register with more than half
the cycle to spare.

slc8 floorplans
^^^^^^^^^^^^^^^

The slc8 blocks were run to the floorplan on commit b9e104e, before the
registered block boundaries and before the crossbar was split into its two
parts (``make pnr VARIANT=slc8 PNR_BLOCKS=<block> PNR_STEP=floorplan``), and
each macro placement was checked with ``syn/pnr/macro_channels.tcl`` on
``2_3_floorplan_tapcell.odb``. Cells are counted after synthesis and
include the macros. Utilization is the flow's figure after the floorplan,
macros included. The data, wb and glue floorplans were run again with the
current grid on commit 7ebccb8 and have both supplies connected, and the
supplies column of the other blocks is the check of the grid with the macro
halo.

=======  ======  ======  =============  ===========  ================  ======================
Block    Cells   Macros  Die um         Utilization  Rowless channels  Supplies connected
=======  ======  ======  =============  ===========  ================  ======================
data     22,014  136     900 x 720      68%          0                 both
mshr     16,351  10      140 x 140      25%          0                 both
wb       4,986   11      77.7 x 77.7    36%          0                 both
tagpipe  29,733  46      305.4 x 305.4  35%          0                 both
glue     10,295  14      102.3 x 102.3  41%          0                 both
port     31,292  12      131.4 x 131.4  41%          0                 both
mem      33,443  0       111.8 x 111.8  40%                            both
part     22,787  0       96.4 x 96.4    42%                            both
=======  ======  ======  =============  ===========  ================  ======================

The data unit and the MSHRs keep their slc2 dies and macro placements,
because they hold the same macros and about the same logic as in slc2
(20,728 and 16,342 cells, from the same runs with ``VARIANT=slc2``). The
other blocks are sized by utilization, as in slc2, and the wb, tagpipe and
glue dies come out within 7 um of their slc2 size (78.2, 304.0 and
95.6 um).
