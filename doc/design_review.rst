Design review record
====================

The plan was reviewed before any RTL by reviewers who had only the
requirements and the plan. They worked concrete cases through it and reported
the faults they could show. A second review of the plan later added two cases
(R1 and R2), a review of the slice area redesign six more (A1 to A6), and a review of
the physical closure changes (the data array in bank groups, the T4 launch,
the reset tree, the flush wait and the unit layout) five more (C1 to C5), and
a review of the registered block boundaries five more (D1 to D5), and a
review of the rules that keep walk steps out of a new request's way six
more (E1 to E6). The E cases were worked on the documents, with a cycle
model of T0 to T4 outside the project for the loaded figures. Every fix
below is in the design except D4, whose fix is listed in the known issues,
and E1 and E2, which have none. The last column names the test
or run that covers the case. Where that test does not exist yet, the column
says so, and the case is in the known-issues list.

.. list-table::
   :header-rows: 1
   :widths: 6 34 12 30 18

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covering test or run
   * - P1
     - slc2 tag entry of 34 bits can't hold a 23-bit tag with valid, dirty,
       partition and check bits
     - requirement conflict
     - 36-bit entries in both variants: slc8 has a 21-bit tag and a 2-bit
       stamp, slc2 a 23-bit tag and no stamp
     - ``make lint`` and ``make elab`` on both variants; every slc2 test,
       with ``top_random_mix`` using tag bits up to PA[39]
   * - P2
     - an exclusive monitor in the port lets an exclusive write pass while a
       write from another port to the same line is still in the crossbar, so
       both succeed
     - data corruption
     - reservations are kept at each slice's commit point, where writes to a
       line are serialized
     - ``top_excl_race``, ``top_excl_evict``; ``tagpipe_excl``
   * - O1
     - a write-back allocated at T4 is invisible to a younger op on the same
       line in T1-T3, which fetches stale data
     - data corruption
     - same-set hold at T0 makes every T4 decision visible to younger ops;
       the memory port asserts that no read and write to one line are
       outstanding together
     - ``make model`` (slc_pipe, case ORD-O1); ``top_ord_o1``,
       ``top_victim_reread``, ``top_one_set``, ``tagpipe_o1``; the memory
       port's ordering assertion
   * - O2
     - an MSHR takes a write merge after its install has committed, and the
       write is lost
     - data corruption
     - the install closes the MSHR to new matches at its commit
     - ``make model`` (slc_msgs, case ORD-O2); ``top_ord_o2``,
       ``top_fill_write_stream``, ``tagpipe_o2``
   * - O3
     - a park at T4 is not seen by a younger write to the same line, which
       commits first and is later overwritten
     - data corruption
     - parks are T4 decisions covered by the same-set hold
     - ``make model`` (slc_pipe, case ORD-O3); ``top_ord_o3``,
       ``top_park_order``, ``tagpipe_o3``
   * - L1
     - a correctable-error rewrite puts an old word back over a younger write
     - data corruption
     - rewrites and scrubs are read-correct-write ops in the in-order data
       queue, queued only for a valid way
     - ``data_errors`` (correctable errors and the rewrite op); ``top_scrub``
       (a write right behind a corrected read keeps the write)
   * - L2
     - ops already in T1-T4 overflow the replay queue and the pipe freezes
     - hang
     - parking admitted by credit at T0; a replaying op keeps its entry
     - ``make model`` (slc_pipe, case ORD-L2); ``top_ord_l2``,
       ``top_replay_fill``, ``tagpipe_l2``; replay-queue overflow assertion
   * - L3
     - a fill error leaves partly written words unpoisoned
     - data corruption
     - a word loses poison only when all eight bytes are written
     - ``mshr_fill_errors``, ``top_fill_error``, ``top_random_mix``
   * - L4
     - a fixed check pattern can't mark every data value as poisoned
     - data corruption
     - check bits XORed with a fixed poison mask, so the syndrome equals the
       mask for every value
     - ``ecc_data_secded``
   * - L5
     - a delayed walker pass lets two epoch steps fall inside one pass, so
       stamps alias
     - requirement missed
     - an epoch step is held until every slice has started a new pass
     - ``csr_epochs`` (the generators in ``slc_part`` against a cycle model,
       with a slice starved for two epochs and pass starts in a step cycle
       and the cycle after it); ``top_epoch_hold`` (a step held while one
       slice's pass is late); ``top_walker_starved`` (every port streaming
       hits into one slice at the minimum epoch for nine epochs)
   * - L6
     - one set write can remove several lines, and a tag UE has no
       trustworthy partition
     - requirement missed
     - at most one removal per set write; a tag UE sends no event and sets a
       sticky inexact status
     - ``tagpipe_ecc`` (tag UE sends no event and flags inexact);
       ``top_flush_shrink_inflight``, ``top_flush_range``, ``top_flush_way``
       (occupancy against the model after flushes); ``top_err_log`` (tag UE
       sets STATUS.INEXACT)
   * - L7
     - a write-back error drops the only copy of dirty data silently
     - requirement missed
     - logged as fatal with the line address; the line is undefined from
       then on
     - ``mshr_wb_random`` (error event with the line address);
       ``csr_errors`` (log, counter and interrupt with the reset enables);
       ``top_wb_error``
   * - L8
     - a partition commit between T3 and T4 makes an op commit a way outside
       the mask it read
     - requirement missed
     - tables read once at T3; the trace records the version
     - ``top_commit_stream``, ``tagpipe_l8``
   * - B1
     - head-of-line blocking at the slices caps read-hit bandwidth near
       105 B per cycle
     - requirement missed
     - per-port output queues at each slice and per-beat arbitration at the
       port, and a four-entry read queue per port in the crossbar that can
       send two requests of a port to two slices in one cycle
     - ``perf_read_bw``, ``perf_read_bw_offset``, ``top_hit_bandwidth``,
       ``xbar_random``, ``xbar_sweep``
   * - B2
     - every line op returns two beats, so slc2 reaches 25 of 29 B per cycle
     - requirement missed
     - line ops carry a beat mask and only those beats move
     - ``perf_read_bw_32b`` (slc2), ``top_beat_mask_bandwidth``,
       ``perf_read_bw_offset``
   * - B3
     - 32 return lines per port cap reads in flight at 128 lines
     - budget missed
     - 48 return lines per port
     - ``perf_mem_bw``, ``top_memory_bandwidth``
   * - B4
     - a miss costs four tag accesses, so misses at memory rate and a
       restamping walker need 1.125 accesses per cycle
     - budget broken
     - new tag written at miss commit, installs touch tags only when they
       change
     - ``top_walker_slots`` (misses at memory rate with a restamping
       walker: no late pass, bandwidth and walk steps per slice printed)
   * - B5
     - the latency budget left out the return buffer and wire delay
     - requirement at risk
     - bypass for the next beat in order, two stages per crossbar hop, data
       address issued at T4
     - ``perf_latency``, ``smoke_latency``, ``top_hit_latency`` (16 cycles
       since the bank groups' read and decode stages and the T4 launch); timing at 600 MHz by
       ``make synth VARIANT=slc8`` and ``VARIANT=slc2``, which meet
       1667 ps with no failing endpoint (Synthesis, Results)
   * - R1
     - a flush reports done while a selected line's ordinary victim
       write-back (or a no-allocate write-around) is still unacknowledged,
       so software sees stale memory
     - data corruption
     - the flush also waits for the B response of every write-back entry
       that was pending at flush start or allocated before the walk and the
       marked MSHRs finished
     - ``top_flush_r1_victim``, ``top_flush_r1_around``,
       ``slice_maint_flush_r1``
   * - R2
     - a weight-2 poison mask plus one bit flip gives the syndrome of a
       single-bit error, so poisoned data is "corrected" into clean data
     - data corruption
     - the poison mask has odd weight and is no column of the code, so one
       further flip gives an even, uncorrectable syndrome
     - ``ecc_data_secded``
   * - A1
     - a set write sent from the commit register takes the T4 slot of the
       next op, so misses at memory rate with a restamping walker need about
       1.6 tag slots per cycle
     - requirement missed (walker deadline)
     - the set write keeps its own copy of the set
     - ``top_walker_slots``, ``tagpipe_bandwidth``
   * - A2
     - response queues without per-port heads add a cycle to an unloaded
       hit (16 in all, 17 with an AR register slice) and bring back
       cross-port blocking
     - requirement at risk (latency, bandwidth)
     - the four heads stay, and AR has no register slice
     - ``perf_latency``, ``smoke_latency`` (16 cycles), ``perf_read_bw``,
       ``top_hit_bandwidth``
   * - A3
     - a range flush stepping one way per slot needs 16,384 steps per slice,
       and flush steps going ahead of walk steps starve the walker, which
       freezes every epoch through the hold. A long CLEAN of dirty lines
       under slow B responses starves it the same way
     - requirement missed (walker deadline)
     - the per-way range compares stay, and an urgent walk step goes ahead
       of flush steps
     - ``top_flush_walker``, ``slice_maint_walk_flush``,
       ``top_flush_range``; ``top_epoch_hold`` no longer reaches a late
       pass (known issues)
   * - A4
     - moving payloads to arrays and the listed cuts deliver about 8,000 of
       the 28,000 cells needed
     - target missed (slice area)
     - measure each submodule first, take request fields off the pipeline,
       narrow the CAMs, and list what remains with its cost
     - ``make synth-slice VARIANT=slc8`` (Synthesis, Slice area budget); the
       miss is in the known issues
   * - A5
     - a shared tag corrector that reloads its syndromes every cycle
       corrects a later bad way of a set with the syndromes of the next op
     - data corruption
     - the syndromes are loaded at the T2-to-T3 move and each is cleared as
       its way is corrected
     - ``tagpipe_ecc_shared`` (two and three bad ways with an op behind),
       ``tagpipe_ecc_multi``
   * - A6
     - a small regfile macro with its halo costs more silicon than its flops
     - area
     - macros only for arrays of several hundred bits or more
     - ``make elab`` and ``make synth-slice VARIANT=slc8`` macro counts; two
       arrays below that size are listed in the known issues
   * - C1
     - a read hit launched at T4 queues its second beat, and in the next
       cycle a second hit launches while S0 issues that beat, so two group
       read registers load and one word is lost at the single select
     - data corruption or hang
     - a launch is taken only when the op queue is empty, S0 issues nothing
       and no data stage is stalled, and it takes S0's slot; the critical
       beat rides the tag pipeline to T4
     - ``data_launch_stream``, ``data_merge_landing`` (launched and issued
       reads behind merge beats that the MSHRs hold in the landing),
       ``data_launch_drop`` and ``data_random_launch``; the assertions
       ``launch_alone_a`` and ``one_group_load_a``; ``tagpipe_launch``
   * - C2
     - with every write-back entry busy and a flush step waiting, a parked
       miss with a dirty victim loses each released entry at T4 to a stash
       write already in T1-T3, so it never commits
     - hang
     - a released entry is kept for the op it is given to, the flush step
       or the oldest woken parked op, in turns, until that op commits
     - ``tagpipe_keep_flush``, ``tagpipe_keep_replay``,
       ``tagpipe_keep_alternate``, ``slice_maint_flush_pressure`` (seeds 1
       to 20), ``top_flush_release_share``, ``top_flush_clean_inv_misses``
   * - C3
     - the latency count added a flight stage that only replaces the
       central access flops, and left a decode stage open
     - requirement at risk (16 cycles)
     - the access registers move to the groups without a cycle, the group
       read register and the decode stage add one each, and the T4 launch
       wins one back, so an unloaded hit takes 16 cycles
     - ``top_hit_latency``, ``perf_latency`` and ``smoke_latency`` in both
       variants
   * - C4
     - the group registers, about 630 flops per group less the central
       flops they replace, grow a slice that already misses its area
     - target missed (slice area)
     - the miss stays listed with its best figure, and the group registers
       get their own line in the per-unit table
     - ``make synth-slice VARIANT=slc8`` and ``VARIANT=slc2`` (Synthesis,
       Slice area budget); the miss is in the known issues
   * - C5
     - unit layouts with a flat fraction of the period on every port split
       a path between two runs, and neither contains the wire between the
       units
     - requirement at risk (600 MHz in layout)
     - every port has a budget from the floorplan (the source's time plus
       the wire on an input, the period less the source's time on an
       output), stated per group of ports in the unit SDC, and the slc2
       slice is assembled once from the unit abstracts
     - the port budgets of ``syn/pnr/unit.sdc``; ``make pnr VARIANT=slc2``
       for the unit blocks; the assembled slice has not been run (known
       issues)
   * - D1
     - a landing register in series at the crossbar, at T0 and at the
       response switch, with the launch through the flight register and a
       decode stage, makes an unloaded read hit take 19 cycles or more
     - requirement missed (16 cycles)
     - an arbitrating receiver lands only an input that loses, and an input
       with an empty landing goes straight to its arbiter; the T4 launch
       bypasses the flight register to a 2:1 select at the group access
       registers
     - ``perf_latency``, ``smoke_latency`` and ``top_hit_latency`` in both
       variants (16 cycles); ``xbar_random`` checks each landing against its
       arbiter; the tag pipeline's landings are not in the design yet
   * - D2
     - an install of a line commits, its data op is still in the data unit's
       input landing in the next cycle when a read hit to the line launches
       on an empty queue, and the read returns the old line
     - data corruption
     - the launch enable is a data unit flop set a cycle ahead, which also
       needs an empty landing, flight register and queue and no commit with
       data work in the launch cycle, and a launched beat is dropped if that
       commit had data work
     - ``data_launch_r2`` and ``data_launch_r2_tag`` (a read hit one cycle
       after the install of its line and after a write hit to its beat);
       ``top_hit_adjacent`` in both variants, where the same-set hold keeps
       two commits on one set 5 cycles apart, so the read hit commits 5
       cycles after the install or write hit, with the data checked by the
       model
   * - D3
     - one port's queue in a slice is full, its beat waits in a shared
       landing in front of the queues, and reads for every other port stop
     - requirement at risk (115 B/cycle)
     - the data unit counts credits per port response queue, beats in
       flight included, with no shared landing
     - ``slice_rsp_random``; ``top_rready_stall`` in both variants, which
       prints the other ports' bandwidth and checks every beat of the held
       port
   * - D4
     - miss A takes MSHR 3 at cycle 20, the registered free vector still
       shows 3 free at cycle 21 and miss B takes it too; likewise two dirty
       victims with one spare write-back entry
     - data corruption or hang
     - the tag pipeline holds the free vector of every resource that T4
       allocates and the kept write-back entry, takes an entry at commit and
       gets it back from the owner's registered release; a release that
       meets a read merge or forward into the same entry in the cycle after
       its commit is dropped, and the entry is released again later
     - ``tagpipe_alloc_mshr`` and ``tagpipe_alloc_wb`` (misses and victims
       at T4 in consecutive cycles with one free MSHR or one spare entry),
       ``tagpipe_release_race``, the MSHR uniqueness proof on the free
       vector interface (``make prove``), ``top_stress_wb`` in both variants
   * - D5
     - a flush command is written at APB cycle c, and the slices' busy
       returns through their output flops after a status read at c+2 has
       seen idle and done, so a partition is handed on before its flush
     - requirement missed
     - the registers set flush busy on accepting a command and clear it only
       when every slice has returned that command's toggle with its done; a
       second command is refused on the same state
     - ``csr_flush`` (a done left from an earlier command never ends a new
       one); ``top_flush_idle_window`` in both variants
   * - E1
     - a walk step whose set has a correctable tag way spends a cycle in T3,
       and a read issued one or two cycles after it waits in T2 and reads
       its set again; a read of the same set also corrects the way itself
     - requirement missed (16 cycles)
     - none: every op that finds a tag error costs its correction cycles;
       listed in the known issues
     - ``top_walk_rewrite_hit_latency`` in both variants (18 and 19 cycles,
       listed as failing)
   * - E2
     - a walk step with a data scrub due commits a data op, and the launch
       of a read hit right behind it is refused, so the read takes the
       loaded path
     - requirement missed (16 cycles), 18 to 23 cycles when measured
     - a launched read may pass a rewrite or scrub that waits unstarted,
       the data unit holds the rewrite's start for up to seven cycles while
       the tag pipeline flags a read at T0 to T2, rewrite beats in flight no
       longer refuse the launch, and a read that meets the rewrite's row
       leaves the error report to it (Data array notes, T4 launch)
     - ``top_walk_scrub_hit_latency`` in both variants; ``data_scrub_pass``
       and ``data_scrub_hold``
   * - E3
     - walk steps on schedule that wait for T1 and T2 to be empty of any op
       never issue under reads every three cycles, so most steps of a pass
       turn urgent and go ahead of requests
     - requirement at risk (pass deadline)
     - a walk step on schedule waits only for other walk steps in T1 and T2
       and for a writing walk step in T4
     - ``top_walker_starved``, ``top_walker_slots``,
       ``top_walker_pass_spacing``, ``tagpipe_walk_priority``
   * - E4
     - a writing walk step yields while an op waits in T2 behind a held T3,
       and that op's read again takes the port ahead of the request's read
     - cosmetic (loaded throughput)
     - the step yields only when no op stays in T2
     - no test; the cover point ``walk_yields_c`` counts the yields
   * - E5
     - a request that corrects a tag way in T3 while the walk step of its
       set commits loses the step's restamp mask if the mask is read from
       the step only, and its set write undoes the restamp
     - requirement at risk (stamp aliasing)
     - the request keeps the step's masks in its T3 record and the restamp
       mask in its T4 record until it commits
     - ``tagpipe_walk_restamp_behind`` takes the mask at every position
       without a tag error; no test combines a restamp with a tag error in
       one set
   * - E6
     - a tag way goes bad between the walk step's read and the request's
       read, and the request drops it with the step's errors, so the error
       is never logged and an uncorrectable way leaves its line without an
       occupancy event
     - requirement at risk
     - the request takes the ways the step corrected and reports only the
       others
     - no test plants an error between the two reads
