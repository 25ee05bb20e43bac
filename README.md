# Nucla-SLC

Nucla-SLC is a memory-side system-level cache IP in SystemVerilog. It sits
between a coherent interconnect and the memory controllers, holds no coherence
state, and partitions its ways among sixteen hardware partitions. Two variants
are built from one RTL.

| | slc8 | slc2 |
|---|---|---|
| capacity | 8 MiB, 8 slices | 2 MiB, 2 slices |
| organization | 1,024 sets x 16 ways x 64 B per slice | same |
| request ports | 4 x AXI4 slave, 256 bit | 2 x AXI4 slave, 128 bit |
| memory ports | 2 x AXI4 master, 256 bit | 1 x AXI4 master, 128 bit |
| partitions | 16, way masks and decay | 16, way masks |
| registers | APB4 | APB4 |
| target | ASAP7, 600 MHz | ASAP7, 600 MHz |

```
 AXI4 slave ports                                     AXI4 master ports
 s0..s3 --> slc_port x4 --+                     +--> slc_mem x2 --> m0, m1
                          |                     |
                          v                     |
                       slc_xbar <--> slc_slice x8
                                      slc_tagpipe (slc_repl, replay, exclusive monitor)
                                      slc_mshr, slc_wb, slc_data, slc_maint
 APB4 --> slc_csr <--> slc_part --> partition tables to every slice
```

## Features

- INCR, WRAP and FIXED bursts of any size, narrow and unaligned, split into
  64 B line ops with a beat mask and critical beat first.
- Partition ID and allocation hint (normal, stash, no-allocate) on AxUSER,
  poison per 64-bit lane on WUSER and RUSER.
- Five-stage tag pipeline per slice with a same-set hold, 24 MSHRs with
  secondary merging and fetch-and-merge, 16 write-back entries with
  forwarding, a 16-entry age-ordered replay queue, and an exclusive monitor
  at the commit point.
- SECDED on tags (36,29) and data (72,64), with poison that survives one
  further bit flip.
- Shadowed partition tables committed in one cycle, per-partition occupancy,
  read hit and read miss counters over APB4.
- Per-partition line decay in slc8: an epoch generator per partition, 2-bit
  stamps, dead lines replaced ahead of PLRU, and a walker per slice that
  visits every set within 2^12 cycles, restamps dead lines so stamps never
  alias, rewrites correctable tag errors and scrubs data at a programmable
  rate.
- Flushes by partition, address range or way mask (CLEAN, INV, CLEAN_INV),
  an error log with counters per kind, and interrupts. A walk step that is
  behind its schedule goes ahead of flush steps.

## Release

Release 1.0 is not made. Every feature of the specification is built, and no
data corruption or hang is known, but a release also passes `make pnr`. The
block boundaries are registered in every unit, and every layout block of
both variants passes the boundary check before placement (`make pnr-check`).
Every output is checked for hold, and a block fails on an unconnected
supply. With these constraints the slc8 memory port, write-back unit and registers
pass, and so do the slc2 glue, write-back unit, memory port and crossbar on
older commits of the same RTL. The slc8 glue misses by 6 ps at an output.
The data unit misses by about 1.1 ns in its decode stage, so the slice
cannot be assembled, and the tag pipeline, MSHRs, ports and crossbar
switches of slc8 have not passed a layout (Known issues, Layout). `make pnr`
therefore fails. The slice logic is also above its 60,000-cell budget.
The table under Measured results gives each figure against its target, and
`doc/known_issues.rst` lists every miss with its best figure.

The specification is in `doc/` (reStructuredText), starting at
`doc/interface.rst`. The register header is `sw/slc_regs.h`. What is not yet
built or not yet passing is listed in `doc/known_issues.rst`.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants, and the Verible format of every SystemVerilog file |
| `make test VARIANT=slc8 SEED=11` | unit and top-level tests of one variant; closes with `N passed, N failed` |
| `make seeds VARIANT=slc8 SEEDS="1 2 3"` | the random top-level tests over further seeds, outside CI |
| `make elab` | Yosys `read_slang` elaboration of both variants, failing on latches, loops, undriven or multiply driven nets |
| `make model` | Murphi models of the slice ordering rules (needs Debian's `rumur`) |
| `make prove` | SymbiYosys full proofs of MSHR uniqueness, MSHR retirement, replay age order and mask compliance at small sizes |
| `make coverage` | Verilator line, branch and cover property coverage of both variants, with a per-file table of `rtl/`, outside CI |
| `make mutants` | runs the drawn one-line mutants (deliberate test bugs, applied to copies, 31 rows) against their tests, then proves the survivors that the table calls equivalent with eqy, and prints the counts |
| `make synth-slice VARIANT=slc8` | OpenROAD flow synthesis of one slice, for the area figure |
| `make synth VARIANT=slc8` | OpenROAD flow synthesis |
| `make pnr VARIANT=slc2` | OpenROAD flow layout of the variant unit by unit at full size (`PNR_BLOCKS` selects blocks, `PNR_STEP` stops at a step, and `PNR_STEP=report` only times a routed block again), one at a time, smallest first (`PNR_JOBS=2` runs two at once and needs about 32 GB), then the slice assembled from the unit abstracts; every block is judged even after one fails, and a block fails on an unconnected supply, an unrouted net, a DRC violation or negative slack (see the known issues for the blocks that pass) |
| `make pnr-check VARIANT=slc2` | synthesis of every layout block of the variant, then OpenSTA on its netlist with the unit SDC at WC; a block fails when an input reaches an output within the cycle or a setup slack is negative (`PNR_BLOCKS` selects blocks) |
| `make gate VARIANT=slc2` | the flat slice netlist of `make synth-slice` (synthesized first when missing or older than the RTL) started from X in Icarus, checked for known control outputs after reset, then in the top-level testbench beside the RTL slice for the smoke test and one random test, from random flop values; `GATE_BLOCK=port` runs only the check from X, on the routed netlist of that block |

`make test` builds each testbench once per variant, up to two at a time (the
top-level testbench holds every top-level test, and the ECC and MSHR unit
benches, which do not depend on the variant, are shared by both), and then
runs the tests in parallel, one per core. A rebuild compiles only the
generated C++ files that changed, so a one-line RTL change recompiles a few
files of each bench. `TESTS='top_*'` selects tests by name. Logs go to
`build/<variant>/`, and the measured figures of a run are collected in
`build/<variant>/figures.txt`.

`make pnr` lays out each variant unit by unit at full size, from one
configuration and one SDC under `syn/pnr/`: the tag pipeline with its macros,
the MSHRs, the data unit with its four bank groups, the write-back unit, the
slice glue, the ports, the crossbar, the memory ports and the registers. The
slice holds about 98,000 cells of logic and the slc2 top level about 105,000
without its slices, both past the 40,000 cells that one run of the stock
flow takes, and a whole-slice run stopped in detailed placement between the
bank macros. The slc8 crossbar (about 67,000 cells) is checked and laid out
in two parts along its independent channels, the request switch and the
response switch, each at full width. Every port of a unit has a minimum and
maximum delay budgeted from the floorplan, and the slc2 slice is then
assembled from the unit abstracts to check the wires between units.

CI runs `bash .ci/run`, which runs lint, elab, the proofs, the tests of both
variants and the mutants side by side, each into its own log, and prints the
time of each phase and the wall time.
The tools come with the rtl-flow machine image (Verilator 5.052, slang,
Verible, Yosys with `read_slang`, SymbiYosys with ABC and Yices, and eqy); a missing
tool fails the run.

## Measured results

Each performance test prints its figures as lines of the form
`FIGURE <name> <value> <unit> target <op> <value>`, and `make test` collects
them in `build/<variant>/figures.txt`.

| item | figure | target | measured | make target |
|---|---|---|---|---|
| read-hit bandwidth, 64 B reads, slc8 | `read_hit_bw_64b_sweep` | at least 115 B/cycle | 127.4 B/cycle | `make test VARIANT=slc8 SEED=11` (`perf_read_bw`) |
| read-hit bandwidth, 64 B reads at a 32 B offset, slc8 | `read_hit_bw_64b_at32_sweep` | at least 115 B/cycle | 127.9 B/cycle | `make test VARIANT=slc8 SEED=11` (`perf_read_bw_offset`) |
| read-hit bandwidth, 128 B reads over line pairs, slc8 | `read_hit_bw_128b_pairs` | at least 115 B/cycle | 127.8 B/cycle | `make test VARIANT=slc8 SEED=11` (`top_hit_bandwidth`) |
| read-hit bandwidth, slc2 (64 B and 32 B reads) | `read_hit_bw_64b_sweep`, `read_hit_bw_32b_sweep` | at least 29 B/cycle | 32.0 B/cycle for both | `make test VARIANT=slc2 SEED=11` (`perf_read_bw`, `perf_read_bw_32b`) |
| unloaded read-hit latency, AR to first R | `read_hit_latency_64b`, `read_hit_latency_32b`, `read_hit_latency_walk_step`, `read_hit_latency_walk_write`, `read_hit_latency_walk_scrub`, `read_hit_latency_walk_rewrite` | at most 16 cycles | 16 cycles, both variants, also for reads whose line op reaches T0 0 to 8 cycles after the walk step of their set, with walk steps that scrub (SCRUB_SHIFT 0 and 4) that set, its scrubbed way included, or a run of other sets, and in slc8 with walk steps that restamp that set or a run of other sets (the data array's group read and decode stages add two, the T4 launch wins one back); with walk steps that rewrite tag errors, up to 19 cycles in their own sets and 18 in others, missed (Known issues) | `make test VARIANT=slc8 SEED=11` (`perf_latency`, `smoke_latency`, `top_hit_latency`, `top_walk_hit_latency`, `top_walk_write_hit_latency`, `top_walk_scrub_hit_latency`, `top_walk_rewrite_hit_latency`) |
| longest wait of a read into a slice under a CLEAN flush with slow B responses | `flush_walker_flushed_slice_read_wait` | none set | 108 cycles | `make test VARIANT=slc8 SEED=11` (`top_flush_walker`) |
| reset release to first PREADY and first ARREADY | `reset_release_to_pready`, `reset_release_to_arready` | none set | 6 and 1,040 rising edges, both variants | `make test VARIANT=slc8 SEED=11` (`top_reset_first_cycle`) |
| memory bandwidth under a miss stream | `memory_read_bw_64b` | one read beat per cycle per memory port (64 B/cycle in slc8, 16 in slc2) | slc8 63.0 B/cycle, slc2 15.9, missed (Known issues) | `make test VARIANT=slc8 SEED=11`, `make test VARIANT=slc2 SEED=11` (`perf_mem_bw`) |
| write-hit bandwidth, every port writing whole resident lines | `write_hit_bw_64b` | none set | slc8 115.5 B/cycle of the ports' 128 with 36.8 cycles from AW to B, which the 16 bursts of a port's write burst table allow at about 28 B/cycle per port; slc2 32.0 of 32 | `make test VARIANT=slc8 SEED=11`, `make test VARIANT=slc2 SEED=11` (`perf_write_bw`) |
| write-back bandwidth, dirty victims of full-line write misses, B after 8 cycles | `writeback_bw_64b` | one write beat per cycle per memory port, less one line in the window | slc8 64.00 B/cycle of 64, slc2 16.00 of 16 | `make test VARIANT=slc8 SEED=11`, `make test VARIANT=slc2 SEED=11` (`perf_writeback_bw`) |
| R bandwidth of reads forwarded from write-back entries whose B is held, at most three reads open per slice | `forward_bw_one_port`, `forward_bw_all_ports`, `forward_bw_one_slice` | none set | one port over every slice: slc8 32.0 B/cycle, slc2 16.0; every port: slc8 73.1 in all (18.3 per port), slc2 16.0 (10.7 and 5.3, the cap taken in port order); one port from one slice: slc8 9.1, slc2 8.0 | `make test VARIANT=slc8 SEED=11`, `make test VARIANT=slc2 SEED=11` (`perf_forward_bw`) |
| R bandwidth of read misses served from the MSHRs, memory latency 10 | `fill_bw_one_port`, `fill_bw_all_ports` | none set | one port: slc8 32.0 B/cycle, slc2 15.8; every port: slc8 63.7 in all with the memory ports at 64.0, slc2 15.9 with the memory port at 16.0 | `make test VARIANT=slc8 SEED=11`, `make test VARIANT=slc2 SEED=11` (`perf_fill_bw`) |
| read-hit bandwidth of the other ports while one port's RREADY is held low, then slow | `rready_stall_others_read_hit_bw_alone`, `_held`, `_slow` | none set | slc8 95.8, 96.0 and 96.0 B/cycle over three ports; slc2 16.0 B/cycle for the one other port in all three phases; no beat of the held port lost | `make test VARIANT=slc8 SEED=11` (`top_rready_stall`) |
| isolation, exclusive mask with aggressors | `isolation_hit_change`, `isolation_evictions` | identical hits, no evictions | 0 hits apart, 0 evictions | `make test VARIANT=slc8 SEED=11` (`perf_isolation`) |
| read-hit bandwidth into one slice while its walker steals slots | `walker_starved_read_hit_bw` | none set | 23.1 B/cycle, no late pass (longest pass 3,848 cycles) | `make test VARIANT=slc8 SEED=11` (`top_walker_starved`) |
| slice area without macros | | under 60,000 cells | slc8 97,666 cells of logic (97,883 with 217 macros), slc2 92,482 (92,699), missed; best figure 75,644 before the bank groups and the registered boundaries | `make synth-slice VARIANT=slc8`, `make synth-slice VARIANT=slc2` |
| timing at 600 MHz, slow corner, before placement | | no negative slack | slc8 +120 ps (1,017,791 cells) and slc2 +115 ps (280,387 cells), no failing endpoint, on commit 3ccd75c; slice alone slc8 +96 ps, slc2 +88 ps | `make synth VARIANT=slc8`, `make synth VARIANT=slc2`, `make synth-slice VARIANT=slc8`, `make synth-slice VARIANT=slc2` |
| RTL line and branch coverage | | 90% of lines and of branches | 98.7% of lines (3,703 of 3,753) and 99.6% of branches (1,161 of 1,166), all 54 cover points hit, over every test of both variants at seed 11 on commit 6c1aeb8, the registered block boundaries; every line and branch not hit is an exclusion with its reason in the test plan | `make coverage` |
| proofs at small sizes | | full proofs | 4 of 4 proved (MSHR uniqueness, MSHR retirement, replay age order, mask compliance) | `make prove` |
| mutants | | 30 drawn rows, each killed or proved equivalent, at most two waived | 31 rows (the 30 and m01, which came back): 26 killed, 5 proved equivalent with eqy in the same run (m04, m18, m19, m40, m42), none waived | `make mutants VARIANT=slc8 SEED=11` |
| gate-level slices | | one top-level test passes on the netlist; from X, every control output known after reset | on commit 6c1aeb8, the registered block boundaries: the slc8 slice netlist of `make synth-slice` (99,256 cells) passed `smoke` and `random_mix` with every slice a netlist and no output different from the RTL slice, and 13 of 13 reset checks from X (the bench build took 3,327 s beside two layouts); slc2 (92,809 cells) passed the same (build 1,402 s) | `make gate VARIANT=slc8`, `make gate VARIANT=slc2` |
| boundary check before placement | | no input reaching an output within the cycle, no negative setup slack against the port budgets | every block of both variants passes with no input reaching an output, with the 200 ps flop figure; worst slack slc2 +54.1 ps (registers, commit 40abe08), slc8 +52.6 ps (registers, commit 4ae8ddc), the tag pipeline on commit bab0605 at +64.9 ps (slc2) and +56.7 ps (slc8), and the data unit on commit 5605e59 at +64.8 ps (slc2) and +65.8 ps (slc8) (Synthesis, Layout) | `make pnr-check VARIANT=slc2`, `make pnr-check VARIANT=slc8` |
| unit layouts at 600 MHz | | every net routed, no DRC violation, both supplies connected, no negative setup or hold slack at WC and BC, with a minimum output delay of -40 ps | pass: slc8 `mem` (WC setup +32.3 ps, BC hold +17.5 ps, commit c77549c), `wb` (+5.7 ps, +7.1 ps, commit 64adbe5) and `part` (+10.4 ps, +16.1 ps, commit 4ae8ddc); slc2 glue, `wb`, `mem` (commit 3a7032d) and `xbar` (ef6bd15); missed: slc8 glue -6.2 ps at WC setup, slc8 `data` -1,124.3 ps after clock tree synthesis (commit c77549c); slc8 `xbar_req` stopped for want of memory; slc8 `mshr`, `tagpipe`, `xbar_rsp`, `port` and both slices not run on this tree (Known issues, Layout) | `make pnr VARIANT=slc8 PNR_BLOCKS=mem` (and `glue`, `data`, `wb`, `part`), `make pnr VARIANT=slc2 PNR_BLOCKS=glue` |

The test figures come from `make test` with seed 11 on the current RTL
(the figures of both variants from the selected tests of the latency,
bandwidth, isolation, flush and reset runs). The timing figures before placement come from `make synth` on commit
3ccd75c. The slice area comes from `make synth-slice` on the current RTL. The layout
figures name the RTL they were run on in the Synthesis notes.

`.ci/run` takes the phases side by side, compiles Verilator's files one by
one instead of in a few large groups, and starts each mutant copy from the
objects of its unchanged bench. On a clean clone of commit 513968e with 8
cores and an empty build folder, with no layout beside it, it took 1,893 s
of wall time, over the half-hour aim: lint 141 s, elab 176 s, proofs
65 s (4 of 4), slc8 tests 1,225 s (183 passed, 0 failed, with
`top_epoch_hold` and `top_walk_rewrite_hit_latency` listed), slc2 tests
1,534 s (159 passed, 0 failed, with `top_stress_long_waits` and
`top_walk_rewrite_hit_latency` listed) and mutants 1,893 s (31 rows run: 26
killed, 5 proved equivalent, none waived). The phases
overlap, so their times add up to more than the wall time. Five mutants
survive their tests, and the mutant run proves each of them equivalent with
eqy (Mutation testing).

On a loaded machine, `MUTANT_JOBS=1 TEST_JOBS=2 EQY_JOBS=2 make
mutants VARIANT=slc8 SEED=11 UNITS="csr part"` built each of the four copies
in 10 to 27 s, against 267 to 502 s with the former runner beside it. The
four mutant runs took 81 s against 1,523 s, and the whole command 2,199 s
against 3,183 s, most of it the two eqy proofs with two jobs each.
