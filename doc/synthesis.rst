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
restructured for area and timing. The other rows are the restructured RTL.

=================================  ===========================================================  ==================================
Run                                Result                                                       Make target
=================================  ===========================================================  ==================================
slc8, whole design, before         1,575,566 cells, worst slack -753, total negative slack      ``make synth VARIANT=slc8``
                                   -5,089,218 over 17,452 endpoints
slc8 slice, before                 168,197 cells (191 macros), worst slack -1,361, total        ``make synth-slice VARIANT=slc8``
                                   negative slack -1,846,784 over 3,612 endpoints
slc8, whole design                 1,104,485 cells (1,752 macros), worst slack -43, total       ``make synth VARIANT=slc8``
                                   negative slack -706 over 18 endpoints, slice 104,081 cells
slc8 slice                         107,139 cells (213 macros), worst slack -191, total          ``make synth-slice VARIANT=slc8``
                                   negative slack -1,971 over 50 endpoints
slc2, whole design                 297,878 cells (453 macros), worst slack -43, total           ``make synth VARIANT=slc2``
                                   negative slack -170 over 4 endpoints
=================================  ===========================================================  ==================================

The whole design synthesizes the slice once. A slc8 run takes about half an
hour and a slc2 run about a quarter of an hour on one core, and a slice alone
about ten minutes. The slice alone carries the 30% port delays of the SDC on
its own ports, so paths that start at its inputs are pessimistic against the
whole design. These runs used the RTL one change before the response queue
array was sized for a full queue (Data array, Response queues and acks). That
change widens four credit counters and uses the spare rows of the same macros.

Worst paths
-----------

The worst path that ends in each kept module of the restructured slc8 slice
and of the slc2 design follows. Depth is the number of cells between the
launching and the capturing flop, port or macro pin.

====================  ======  =====  ===============================================================
Module                Slack   Depth  Worst path
====================  ======  =====  ===============================================================
slc_replay (slc8)     -191    37     registered commit record (``u_commit.commit_o``) through the
                                     wake of parked ops to the registered issue choice
                                     (``u_replay.issue_entry_o``)
slc_tagpipe (slc8)    -68     28     partition tables input (``tables_i``) to the T3 result
                                     register (``t4_lookup_q``), a slice input with 30% delay
slc_slice (both)      -43     2      PLRU read address flop to the read enables of the 8 PLRU
                                     macros, a fanout that is not buffered before placement
slc_tagpipe_commit    -12     37     registered commit record to the commit trace register
slc_data              91      31     data bank macro output through SECDED correction to the write
                                     stage register
slc_mshr              170     33     commit trace valid to the install arbiter mask
slc_port (slc8)       -25     25     ``s_awsize_i`` to the write burst table (``u_wr.cur_remaining_q``),
                                     an input with 30% delay
====================  ======  =====  ===============================================================

In the whole slc8 design only two groups fail: the PLRU read enables
(-43 ps, 16 endpoints) and the write burst table of the ports (-25 ps, 2
endpoints). The tag pipeline paths below meet there, so they fail only in the
slice run, whose mapping of the same logic differs. The failing endpoints of
the slc8 slice run fall into these groups:

==========================================================  ======  ==========
Start to end                                                Slack   Endpoints
==========================================================  ======  ==========
commit record to replay issue choice                        -191    5
``tables_i`` to ``t4_lookup_q``                             -68     3
commit record to PLRU RAM write data                        -33     40
commit record to commit trace                               -12     2
==========================================================  ======  ==========

The paths that failed before are gone: the response queue room and the
write-back response queue no longer reach the data bank pins, because a hit
read takes a registered response credit at issue and each bank's macro
address, enable and write word come from flops that only the macros load.
The tag RAM address and enable come from registers set a cycle early in the
same way. The cost is one cycle of read-hit latency in the data unit (Data
array, Pipeline), which takes the unloaded latency from 14 to 15 cycles
against the limit of 16. Every remaining failure starts at the registered
commit record and runs through the replay wake, the PLRU update or the trace
in the same cycle.

Slice area budget
-----------------

``make synth-slice VARIANT=slc8`` maps ``slc_slice`` to 107,139 cells, of
which 213 are macros, so the slice holds 106,926 cells of logic against the
target of 60,000. The table gives the cells of each kept unit without its
kept children and without macros, before and after the restructuring, next
to the budget. The budgets add up to 54,100 cells, which leaves about 10% of
the target as margin. The tag pipeline's budget covers ``slc_tagpipe``,
``slc_tagpipe_lookup`` and ``slc_tagpipe_commit`` together.

The restructuring moved payloads into 1R1W arrays on macros (request and
header queues, response and ack queues, error queues, MSHR target fields and
install records, fill request queue, write-back line addresses and queues,
replay payload), registered every RAM address and enable, and removed the
tag pipeline's T2 hold flops, so that an op held in T2 reads its set again.

===================  ========  ========  ======  ===============================================================
Unit                 Before    After     Budget  What it must hold
===================  ========  ========  ======  ===============================================================
slc_slice_req          15,924     1,703   3,000  per-port read queues and write headers in 1R1W arrays, arbiter
slc_tagpipe            36,260    33,830  11,000  16 tag decoders and encoders, 16 tag compares, T0 to T4 op
                                                 registers, set hazard compares
slc_replay              9,921     7,658   3,000  CAM on 16 line addresses, age order, payload in a 1R1W array
slc_excl                2,442     2,398   1,500  reservation table of the exclusive monitor
slc_repl, decide        2,675     2,675     500  victim choice and commit decision (combinational)
slc_mshr               36,571    19,122   9,000  CAM on 24 line addresses, per-entry state, targets in a 1R1W
                                                 array, free index
slc_mshr_buf            7,045     4,712   2,000  merge of one beat with its strobes and the forward register
slc_wb                 12,504     4,957   5,000  16 line addresses with a CAM for forwarding, entry state
slc_data                7,488     8,265   6,000  strobe merge and pipeline registers of one 32 B beat
slc_data_array         11,711    11,297   6,000  four data decoders and encoders, bank and tile row muxes
slc_slice_rsp          11,361     5,795   3,000  per-port response queues with their payload in one 1R1W array
slc_slice_ack           5,404       475   1,000  per-port ack heads, ack payload in a 1R1W array
slc_slice_err           5,514       853   1,000  error event queues
slc_maint               3,180     3,180   2,000  reset initialization, walker and flush engine
slc_slice                   6         6     100  glue
Total                 168,006   106,926  54,100
===================  ========  ========  ======  ===============================================================

The largest items left are these:

- The tag pipeline's decoded copies of the set in T3, T4 and the set-write
  register, and the per-way partition lookups of T3. One encoded copy with
  only the written way encoded again is the next step.
- The MSHR's flush mark compare, two 34-bit compares for each of 24 entries
  (about 6,000 cells), and its CAM (about 2,500).
- The data array's read mux over the four tile rows of each bank. A split of
  each bank into four RAMs with a one-hot read select measured 6,858 cells for
  ``slc_data_array`` alone.
- The response queue heads, four registers of 270 bits, about 3,200 cells,
  because the library has no flop with an enable.
