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

The specification is in `doc/` (reStructuredText), starting at
`doc/interface.rst`. The register header is `sw/slc_regs.h`. What is not yet
built or not yet passing is listed in `doc/known_issues.rst`.

## Running

| command | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both variants |
| `make test VARIANT=slc8 SEED=11` | unit and top-level tests of one variant; closes with `N passed, N failed` |
| `make elab` | Yosys `read_slang` elaboration of both variants, failing on latches, loops, undriven or multiply driven nets |
| `make model` | Murphi models of the slice ordering rules (needs Debian's `rumur`) |
| `make mutants` | runs the 30 drawn one-line mutants (deliberate test bugs, applied to copies) against their tests |
| `make synth-slice VARIANT=slc8` | OpenROAD flow synthesis of one slice, for the area figure |
| `make synth VARIANT=slc8` | OpenROAD flow synthesis |

CI runs `bash .ci/run`, which runs lint, elab, the tests of both variants and
the mutants.
The tools come with the rtl-flow machine image (Verilator 5.052, slang, Yosys
with `read_slang`); a missing tool fails the run.

## Measured results

| item | target | measured | make target |
|---|---|---|---|
| read-hit bandwidth, 64 B reads, slc8 | at least 115 B/cycle | 127.5 B/cycle | `make test VARIANT=slc8 SEED=11` (`perf_read_bw`) |
| read-hit bandwidth, 64 B reads at a 32 B offset, slc8 | at least 115 B/cycle | 114.2 B/cycle, missed | `make test VARIANT=slc8 SEED=11` (`perf_read_bw_offset`) |
| read-hit bandwidth, slc2 (64 B and 32 B reads) | at least 29 B/cycle | 32.0 B/cycle | `make test VARIANT=slc2 SEED=11` (`perf_read_bw`, `perf_read_bw_32b`) |
| unloaded read-hit latency, AR to first R | at most 16 cycles | 14 cycles, both variants | `make test VARIANT=slc8 SEED=11` (`perf_latency`, `smoke_latency`) |
| memory bandwidth under a miss stream, slc8 | none set | 63.8 B/cycle, 168 reads in flight | `make test VARIANT=slc8 SEED=11` (`perf_mem_bw`) |
| isolation, exclusive mask with aggressors | identical hits, no evictions | 384 and 384 hits, 0 evictions | `make test VARIANT=slc8 SEED=11` (`perf_isolation`) |
| slice area without macros | under 60,000 cells | 135,428 cells with 191 macros, missed | `make synth-slice VARIANT=slc8` |

Timing at 600 MHz has not been checked: no placement or static timing
analysis has been run yet.
