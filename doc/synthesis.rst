Synthesis
=========

The design is synthesized with the OpenROAD flow scripts on ASAP7 at 600 MHz
(1667 ps). Every RAM of the design sits behind one of two wrappers,
``slc_ram_sp`` and ``slc_ram_1r1w``. In simulation they are behavioral
arrays. Under the ``SYNTHESIS`` define, which the flow's slang front end and
our elaboration script both set, they have a second view that maps the array
onto the PDK's macros.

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

=========================  =============  ==================  ===========  =======================
Array                      Organization   Macro               Tiling       Macros
=========================  =============  ==================  ===========  =======================
Tag                        1024 x 576 SP  fakeram_256x64      4 x 9        36 per slice
PLRU                       1024 x 15 1R1W fakeregfile_128x64  8 x 1        8 per slice
Data bank                  8192 x 288 SP  fakeram7_2048x39    4 x 8        32 per bank, 128 per slice
MSHR line buffers          48 x 292 1R1W  fakeregfile_64x64   1 x 5        5 per slice
Write-back line buffers    32 x 292 1R1W  fakeregfile_32x46   1 x 7        7 per slice
Slice write data buffer    32 x 292 1R1W  fakeregfile_32x46   1 x 7        7 per slice
Port read return buffer    96 x 260 1R1W  fakeregfile_128x64  1 x 5        5 per port
=========================  =============  ==================  ===========  =======================

Tiling is given as rows by columns. A data bank is 312 bits wide in macros, so
24 bits per word are unused. The PLRU array fills only 15 of the 64 bits of
its macros, because the wrapper does not fold several narrow words into one
macro word.

Note that the synthesis view returns valid read data only in the cycle after a
read. The behavioral model holds the last read word, but a macro may drive
unknown data while it is idle or being written, so no unit may rely on the
held value. For a 1R1W array the wrapper promises the old word when a read
meets a write to the same address. We assume the regfile macros read before
they write on the shared clock edge, which their Liberty views cannot confirm.
A gate-level simulation model of the macros must behave the same way.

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
and ``syn/constraints.sdc``. Synthesis is hierarchical, keeping the slice,
port, crossbar, memory port, partition and register modules, so that the cell
count of one slice can be read from the report. The area target is a slice
without macros under 60,000 cells. Results go to ``build/syn/``.

The constraints time every data port with a maximum delay of 30% of the
period and a minimum delay of 20 ps against the one clock. The reset input is
excluded, because it is asserted asynchronously and released through the
reset synchronizer.

Both scripts also take a top module and a file list, so that a unit can be
checked alone before the whole design exists.

Results
-------

=====================  ==========  ================================================
Run                    Result      Notes
=====================  ==========  ================================================
elab, slc_part         pass        No macros
elab, slc_csr          pass        No macros
elab, slc8 and slc2    fail        Units missing from the file lists
synth, slc_part        12,918      Cells, 9,811 of them in the event counters
synth, slc8 and slc2   not run     Units missing from the file lists
=====================  ==========  ================================================
