Known issues
============

This is the one list of what does not yet work or is not yet built. Each line
gives the item and its reason. Tests listed under failing tests still run in
``make test``; the runner reports them separately and does not count them as
failures.

Failing tests
-------------

- ``perf_read_bw_offset``: slc8 64 B reads that start 32 B into a line reach
  114.2 of the 115 B per cycle target. Each such read is two line ops of one
  beat, and a port splits one line op per cycle, so the pattern has no slack
  left for slice conflicts between ports.

Features not yet built
----------------------

- RAM read contract: the macros give valid read data only in the cycle
  after a read (Synthesis, RAM read contract), but the behavioural models of
  ``slc_ram_sp`` and ``slc_ram_1r1w`` still hold the last word, so
  simulation cannot show a reader that breaks the contract. With a model that
  drives X outside that cycle, these readers fail: ``slc_slice_req`` (the
  request and header RAMs, held on ``req_o`` while the tag pipeline is not
  ready), ``slc_data`` (the write data buffer, held on ``merge_o``) and
  ``slc_data_array`` (the bank read word). The tag pipeline already registers
  its tag and PLRU reads. The X model waits until these readers register what
  they need.
- Coverage and formal targets in CI.
- ``make pnr`` has no script yet, so nothing has been placed or routed.

Missed targets
--------------

- Slice area: ``make synth-slice VARIANT=slc8`` maps ``slc_slice`` to
  135,638 cells, of which 191 are macros, against the target of 60,000
  cells of logic. The per-unit budget that sums under 60,000 is in the
  Synthesis notes, next to the measured figure of each unit. No redesign
  has been made yet.
- Timing at 600 MHz: ``make synth VARIANT=slc2`` gives a worst setup slack
  of -633 ps with 4,036 failing endpoints at the slow corner before
  placement. That run used the RTL from before the two port fixes and before
  the decay and flush logic. The worst paths run from the room of the
  per-port response queues through the data queue to the data bank address
  pins (-633 ps), from the write-back response queue to the data bank
  address pins (-455 ps), and from the tag pipeline's set-write flag to the
  tag RAM address pins (-501 ps, a select that fans out to every address pin
  of 36 macros). ``make synth VARIANT=slc8`` did not finish, so slc8 has no
  whole-design figure.
- Read-hit bandwidth at a 32 B offset, see ``perf_read_bw_offset`` above.

Weaknesses found
----------------

- ``slice_maint_flush_marked`` fails its own cover check at seed 19,
  because no marked MSHR installs after the sweep has passed its set. No
  functional check failed. CI runs it at seed 11, where it passes.
- A range flush of the whole 40-bit space is sent to the slices as the
  every-way selector, because the range size in lines is 34 bits wide. It
  selects the same lines and MSHRs.
- Three files are past the point where a module is split: ``slc_mshr.sv``
  (about 690 lines of code), ``slc_data.sv`` (660) and ``slc_tagpipe.sv``
  (630, after its lookup and commit stages moved into files of their own).
  The MSHR's fill request queue and the data unit's operation queue are the
  natural next cuts.
- The mutant table holds 27 rows, three short of the 30 the flow asks for,
  because the lines of m12, m01 and m07 are gone. No further row has been
  drawn yet.

Flow
----

- The RTL is laid out by hand in Verible's style but has not been passed
  through ``verible-verilog-format``, because the formatter splits the
  arguments of the assertion macros (``$stable(x)`` becomes ``$stable``
  and ``(x)`` on two lines). The files would need format-off markers
  around their assertion sections first.
- CI misses the 10-minute aim for lint, test and elab: about 27 minutes on
  8 cores, and about 58 minutes with the mutants, against the half-hour aim.
  Most of the time is the C++ compilation of the top-level testbench, once
  per variant, and the unit bench builds of the mutant copies.
