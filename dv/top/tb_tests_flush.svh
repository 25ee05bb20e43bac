  // FLUSH RELEASE AND WALKER SPACING TESTS
  import tb_walk_pkg::*;

  localparam string FLUSH_TEST_NAMES = "flush_clean_inv_misses flush_release_share walker_pass_spacing";

  localparam int PASS_CYCLES = 4096;

  // SHARED STEPS
  // Poll FLUSH_STATUS.BUSY for at most `limit` cycles, without the done checks
  task automatic flush_wait_bounded(longint limit, output longint took, output bit done);
    logic [31:0] value;
    longint start;
    start = cycle;
    do begin
      wait_cycles(16);
      slc_flush_status(value);
    end while (value[0] && cycle - start < limit);
    done = !value[0];
    took = cycle - start;
  endtask

  // Every write-back the model expects has reached memory, where its data was compared
  task automatic check_writebacks_acked(string when);
    for (int s = 0; s < NSLICES; s++) begin
      foreach (wb_list[s][i]) begin
        wb_rec w = wb_list[s][i];
        if (!w.sent || w.b_cycle < 0)
          tb_error($sformatf(
                   "%s: %s of line %09h in slice %0d %s",
                   when,
                   w.around ? "write-around" : "write-back",
                   w.line,
                   s,
                   w.sent ? "has no B response" : "never reached memory"
                   ));
      end
    end
  endtask

  // Clean every way, then compare memory with the image for each line
  task automatic check_memory_lines(la_t lines[$], string what);
    int bad;
    slc_flush(WAY, CLEAN, 0, '0, '0, 16'hFFFF);
    slc_wait_idle();
    clear_flush_status();
    wait_quiet();
    check_writebacks_acked(what);
    bad = 0;
    foreach (lines[i]) begin
      string why;
      if (!memory_holds_image(lines[i], why)) begin
        bad++;
        if (bad <= 4)
          tb_error($sformatf("%s: memory does not hold line %09h: %s", what, lines[i], why));
      end
    end
    if (bad > 4) tb_error($sformatf("%s: memory lost %0d of %0d lines", what, bad, lines.size()));
  endtask

  // Misses of one partition, each a full-line write or a read of a new line in the given sets
  bit miss_stop;
  la_t miss_written[$];
  longint miss_wait_max;

  task automatic dirty_victim_misses(int port, int slice, int first_set, int set_count, int part,
                                     int first_tag, int percent, int max_open);
    workers++;
    fork
      begin
        axi_txn open_list[$];
        int n;
        n = 0;
        while (!miss_stop) begin
          @(posedge clk);
          foreach (open_list[i])
          if (open_list[i].done && open_list[i].t_done - open_list[i].t_submit > miss_wait_max)
            miss_wait_max = open_list[i].t_done - open_list[i].t_submit;
          if (!chance(percent) || open_count(open_list) >= max_open) continue;
          begin
            axi_txn t;
            la_t line;
            int index;
            index = n * NPORTS + port;
            line = make_line(slice, first_set + index % set_count, first_tag + index / set_count);
            if (n % 4 == 3) t = line_read(port, 24 + n % 8, line, part);
            else t = line_write(port, 24 + n % 8, line, part);
            if (t.write) miss_written.push_back(line);
            submit(t);
            open_list.push_back(t);
            n++;
          end
        end
        wait_all(open_list);
        workers--;
      end
    join_none
  endtask

  // WALKER PASS SPACING
  // Every port misses into one slice at memory latency 60 to 80 cycles, with
  // 12 bursts open per port in slc8 and 16 in slc2 and a quarter of them
  // partial writes so that victims are dirty, while every walk step scrubs.
  // Installs and the data queue then hold the walk step of set 0 back.
  bit spacing_stop;

  task automatic spacing_misses(int port, int slice, int max_open);
    workers++;
    fork
      begin
        axi_txn open_list[$];
        int n;
        n = 0;
        while (!spacing_stop) begin
          axi_txn t;
          la_t line;
          int index;
          while (open_count(open_list) >= max_open) @(posedge clk);
          index = n * NPORTS + port;
          line = make_line(slice, (index * 7) % NSETS, 4000 + index / NSETS);
          if (n % 4 == 3) t = partial_write(port, n % 8, line, 8 * (n % 8), 8, 1);
          else t = line_read(port, n % 8, line, 1);
          submit(t);
          open_list.push_back(t);
          n++;
        end
        wait_all(open_list);
        workers--;
      end
    join_none
  endtask

  // One row per pass of a slice: offer, take and commit of its walk step of set 0
  function automatic void report_set0(int slice);
    foreach (pass_start_log[slice][n]) begin
      if (n >= offer_cycle[slice].size() || n >= set0_wait[slice].size()) break;
      tb_note($sformatf(
              "slice %0d pass %0d set 0 offered %0d taken %0d committed %0d, at the tag pipeline from %0d, urgent from %0d, cycles withheld %0d, urgent and waiting %0d, data_ready_i low %0d, install offered %0d, request offered %0d",
              slice,
              n,
              offer_cycle[slice][n],
              (n < take_cycle[slice].size()) ? take_cycle[slice][n] : -1,
              pass_start_log[slice][n],
              set0_wait[slice][n].first_seen,
              set0_wait[slice][n].first_urgent,
              set0_wait[slice][n].withheld,
              set0_wait[slice][n].urgent,
              set0_wait[slice][n].data_held,
              set0_wait[slice][n].install,
              set0_wait[slice][n].request
              ));
    end
  endfunction

  // Largest lag from the offer of a pass's walk step of set 0 to its commit
  function automatic longint set0_commit_lag(int slice);
    longint worst;
    worst = 0;
    foreach (pass_start_log[slice][n]) begin
      if (n >= offer_cycle[slice].size()) break;
      if (pass_start_log[slice][n] - offer_cycle[slice][n] > worst)
        worst = pass_start_log[slice][n] - offer_cycle[slice][n];
    end
    return worst;
  endfunction

  // The model checks every pass start against the pass timer. The misses make
  // the commit of set 0 trail its offer by more than 64 cycles, so a check
  // from that commit would see a pass start early.
  task automatic test_walker_pass_spacing();
    logic [31:0] walk_status;
    logic [31:0] irq_status;
    longint start;
    longint lag;
    int slice;
    wait_init();
    slice = NSLICES / 2;
    slc_part_cfg(1, 16'hFFFF, 12, HAS_DECAY);
    slc_commit();
    slc_walk_cfg(1, 0);
    set_latency(knob("lat_min", 60), knob("lat_max", 80));
    spacing_stop = 0;
    for (int port = 0; port < NPORTS; port++)
      spacing_misses(port, slice, knob("max_open", (NPORTS == 4) ? 12 : 20));
    start = cycle;
    wait_cycles(knob("passes", 16) * PASS_CYCLES);
    spacing_stop = 1;
    wait_workers();
    wait_quiet();
    set_latency(20, 40);
    lag = set0_commit_lag(slice);
    tb_note($sformatf(
            "walker pass spacing: slice %0d ran %0d passes in %0d cycles under misses, set 0 committed up to %0d cycles after its offer, %0d late passes",
            slice,
            passes[slice],
            cycle - start,
            lag,
            pass_late[slice]
            ));
    figure("walker_pass_spacing_set0_commit_lag", $sformatf("%0d", lag), "cycles", "none");
    if (lag <= T3_SLACK)
      tb_error($sformatf(
               "set 0 committed at most %0d cycles after its offer, the test needs more than %0d",
               lag,
               T3_SLACK
               ));
    if (passes[slice] < knob("passes", 16) - 1)
      tb_error($sformatf("slice %0d started only %0d passes", slice, passes[slice]));
    if (scrubs_queued[slice] == 0) tb_error("no walk step queued a scrub");
    slc_walk_status(walk_status);
    for (int s = 0; s < NSLICES; s++) begin
      if (walk_status[s] != (pass_late[s] != 0))
        tb_error($sformatf(
                 "WALK_STATUS.LATE bit %0d reads %0d, the model counts %0d late passes",
                 s,
                 walk_status[s],
                 pass_late[s]
                 ));
    end

    slc_irq_status(irq_status);
    if (irq_status[IRQ_WALK_LATE] != (pass_late.sum() != 0))
      tb_error($sformatf(
               "IRQ_STATUS.WALK_LATE reads %0d, the model counts %0d late passes",
               irq_status[IRQ_WALK_LATE],
               pass_late.sum()
               ));
    slc_walk_cfg(0, 0);
    if ($test$plusargs("walk_report")) report_set0(slice);
    wait_quiet();
    check_counters();
  endtask

  // CLEAN_INV UNDER DIRTY-VICTIM MISSES
  // Partition 1 owns ways 0 to 7 and partition 2 ways 8 to 15 of one slice, both
  // dirty in 32 sets. While CLEAN_INV of partition 1 runs, misses of partition 2
  // into the same sets arrive in a quarter of the cycles from every port, and
  // memory answers writes after 600 to 800 cycles, so every write-back entry is
  // taken and the flush and the misses wait for releases. The flush must finish
  // within FLUSH_MISS_BOUND cycles, about four times what an even share of the
  // releases gives.
  localparam longint FLUSH_MISS_BOUND = 100000;

  task automatic test_flush_clean_inv_misses();
    la_t flushed[$];
    la_t others[$];
    la_t every[$];
    longint took;
    longint parks_before;
    longint misses_before;
    longint misses_during;
    longint writes_before;
    bit done;
    int slice;
    wait_init();
    cover_start();
    slice = (NSLICES == 8) ? 3 : 1;
    slc_part_set(1, 16'h00FF);
    slc_part_set(2, 16'hFF00);
    slc_commit();
    for (int set = 0; set < 32; set++) begin
      set_lines(slice, 100 + set, 8, 20, flushed);
      set_lines(slice, 100 + set, 8, 40, others);
    end
    foreach (flushed[i]) submit(line_write(i % NPORTS, i % 8, flushed[i], 1));
    foreach (others[i]) submit(line_write(i % NPORTS, i % 8, others[i], 2));
    wait_quiet();
    if (model_lines_of(1) != flushed.size() || model_lines_of(2) != others.size())
      tb_error($sformatf(
               "set-up left %0d and %0d lines in partitions 1 and 2, expected %0d each",
               model_lines_of(
                 1
               ),
               model_lines_of(
                 2
               ),
               flushed.size()
               ));

    // Slow write responses, misses in a quarter of the cycles, then the flush
    mem_b_lat_min = 600;
    mem_b_lat_max = 800;
    clear_peaks();
    parks_before = outcome_count[OUT_PARK];
    writes_before = mem_w_beats[mem_port_of(flushed[0])];
    miss_stop = 0;
    miss_wait_max = 0;
    miss_written.delete();
    for (int port = 0; port < NPORTS; port++)
      dirty_victim_misses(port, slice, 100, 32, 2, 60, 25 / NPORTS, 8);
    wait_cycles(2000);
    misses_before = outcome_count[OUT_WR_MISS_FULL] + outcome_count[OUT_RD_MISS];
    slc_flush(PARTID, CLEAN_INV, 1);
    flush_wait_bounded(FLUSH_MISS_BOUND, took, done);
    misses_during = outcome_count[OUT_WR_MISS_FULL] + outcome_count[OUT_RD_MISS] - misses_before;
    miss_stop = 1;
    if (!done)
      tb_error($sformatf(
               "CLEAN_INV of %0d dirty lines still busy after %0d cycles under dirty-victim misses",
               flushed.size(),
               FLUSH_MISS_BOUND
               ));
    wait_workers();
    slc_wait_idle(300000);
    mem_b_lat_min = -1;
    clear_flush_status();
    wait_quiet();

    tb_note($sformatf(
            "CLEAN_INV of %0d dirty lines under misses %s after %0d cycles, %0d misses committed meanwhile, the longest took %0d cycles, %0d parks, %0d write-back entries busy at most, %0d memory writes",
            flushed.size(),
            done ? "finished" : "still busy",
            took,
            misses_during,
            miss_wait_max,
            outcome_count[OUT_PARK] - parks_before,
            wb_peak[slice],
            (mem_w_beats[mem_port_of(
              flushed[0]
            )] - writes_before) / MEM_BEATS
            ));
    figure("flush_clean_inv_misses_cycles", $sformatf("%0d", took), "cycles", "none");
    figure("flush_clean_inv_misses_miss_wait", $sformatf("%0d", miss_wait_max), "cycles", "none");
    if (wb_peak[slice] < NWB)
      tb_error($sformatf(
               "only %0d write-back entries of slice %0d were busy at once, the test needs %0d",
               wb_peak[slice],
               slice,
               NWB
               ));
    if (misses_during == 0) tb_error("no miss committed while the flush ran");
    if (model_lines_of(1) != 0)
      tb_error($sformatf("%0d lines of partition 1 left after CLEAN_INV", model_lines_of(1)));
    foreach (flushed[i]) begin
      string why;
      if (!memory_holds_image(flushed[i], why))
        tb_error($sformatf("memory does not hold flushed line %09h: %s", flushed[i], why));
    end
    every = others;
    foreach (miss_written[i]) every.push_back(miss_written[i]);
    check_memory_lines(every, "after the misses");
    cover_need(OUT_FLUSH_INV, "flush dropped lines");
    cover_need(OUT_PARK, "misses parked for write-back entries");
    check_counters();
  endtask

  // RELEASES SHARED BY PARKED MISSES AND A FLUSH
  // In one slice partition 1 owns ways 0 to 3, partition 2 ways 4 to 7 and
  // partition 3 ways 8 to 15, all full of dirty lines. Sixteen misses of
  // partition 2 take every write-back entry while B responses are held, twelve
  // more misses of partition 2 park, and CLEAN_INV of partition 1 starts.
  // Every port then streams 512 B stash writes over the resident lines of
  // partition 3, which are hits in every slice, and the B responses are let go
  // at 300 to 500 cycles. The flush and every parked miss must finish.
  localparam longint SHARE_BOUND = 60000;
  bit stash_stop;
  longint stash_worst;

  function automatic la_t stash_chunk(int index);
    int per_set;
    per_set = 8;
    return la_t'(34'h1000000) + la_t'(8 * (index / per_set)) +
      la_t'((index % per_set) * (NSETS << KBITS));
  endfunction

  task automatic stash_stream(int port, int chunks, int part);
    workers++;
    fork
      begin
        axi_txn open_list[$];
        while (!stash_stop) begin
          axi_txn t;
          while (open_count(
            open_list
          ) >= 4) begin
            @(posedge clk);
            foreach (open_list[i])
            if (open_list[i].done && open_list[i].t_done - open_list[i].t_submit > stash_worst)
              stash_worst = open_list[i].t_done - open_list[i].t_submit;
          end
          t = make_write(
            port,
            32 + urange(
              0, 3
            ),
            {
              stash_chunk(urange(0, chunks - 1)), 6'd0
            },
            512 / BUS_BYTES - 1,
            BUS_SIZE,
            1,
            part,
            1
          );
          submit(t);
          open_list.push_back(t);
        end
        wait_all(open_list);
        workers--;
      end
    join_none
  endtask

  task automatic test_flush_release_share();
    la_t flushed[$];
    la_t victims[$];
    la_t fresh[$];
    la_t stash[$];
    la_t every[$];
    axi_txn first[$];
    axi_txn parked_misses[$];
    longint took;
    longint flush_wb_first;
    longint last_parked;
    longint removed_before;
    bit done;
    int slice;
    int chunks;
    wait_init();
    cover_start();
    slice = (NSLICES == 8) ? 3 : 1;
    chunks = 16 * 8;
    slc_part_set(1, 16'h000F);
    slc_part_set(2, 16'h00F0);
    slc_part_set(3, 16'hFF00);
    slc_commit();
    for (int set = 0; set < 32; set++) begin
      set_lines(slice, 300 + set, 4, 20, flushed);
      set_lines(slice, 200 + set, 4, 40, victims);
      set_lines(slice, 200 + set, 1, 60, fresh);
    end
    foreach (flushed[i]) submit(line_write(i % NPORTS, i % 8, flushed[i], 1));
    foreach (victims[i]) submit(line_write(i % NPORTS, i % 8, victims[i], 2));
    for (int c = 0; c < chunks; c++) begin
      submit(make_write(
             c % NPORTS, 32 + c % 4, {stash_chunk(c), 6'd0}, 512 / BUS_BYTES - 1, BUS_SIZE, 1, 3, 1
             ));
      for (int j = 0; j < 8; j++) stash.push_back(stash_chunk(c) + la_t'(j));
    end
    wait_quiet();
    foreach (stash[i])
      if (model_way(stash[i]) < 8)
        tb_error($sformatf("stash line %09h not resident in ways 8 to 15 after set-up", stash[i]));

    // Sixteen misses take every write-back entry of the slice
    mem_b_lat_min = 300;
    mem_b_lat_max = 500;
    mem_hold_b = 1;
    clear_peaks();
    for (int i = 0; i < 16; i++) begin
      axi_txn t;
      t = line_read(i % NPORTS, 40 + i % 8, fresh[i], 2);
      submit(t);
      first.push_back(t);
    end
    wait_all(first);
    if (wb_sure(slice) < NWB)
      tb_error(
        $sformatf(
        "%0d write-back entries busy in slice %0d, the test needs %0d", wb_sure(slice), slice, NWB
        ));

    // Twelve more misses park, then the flush waits for an entry
    for (int i = 16; i < 28; i++) begin
      axi_txn t;
      t = line_read(i % NPORTS, 40 + i % 8, fresh[i], 2);
      submit(t);
      parked_misses.push_back(t);
    end
    wait_cycles(400);
    foreach (parked_misses[i])
      if (!parked_misses[i].ops[0].parked)
        tb_error($sformatf(
                 "miss of line %09h did not park with every write-back entry busy",
                 parked_misses[i].ops[0].line
                 ));
    removed_before = flush_removed;
    slc_flush(PARTID, CLEAN_INV, 1);
    wait_cycles(400);
    if (flush_removed != removed_before)
      tb_error("the flush removed lines while every write-back entry was held");

    // Stash hits in every slice, then the B responses go
    stash_stop = 0;
    stash_worst = 0;
    for (int port = 0; port < NPORTS; port++) stash_stream(port, chunks, 3);
    wait_cycles(200);
    mem_hold_b = 0;
    flush_wait_bounded(SHARE_BOUND, took, done);
    if (!done)
      tb_error($sformatf(
               "CLEAN_INV still busy %0d cycles after the write responses were let go", SHARE_BOUND
               ));
    wait_all(parked_misses);
    stash_stop = 1;
    wait_workers();
    slc_wait_idle(300000);
    mem_b_lat_min = -1;
    clear_flush_status();
    wait_quiet();

    // The flush must have had a release before the last parked miss took its own
    flush_wb_first = -1;
    last_parked = 0;
    foreach (parked_misses[i])
      if (parked_misses[i].ops[0].commit_cycle > last_parked)
        last_parked = parked_misses[i].ops[0].commit_cycle;
    flush_wb_first = flush_first_writeback;
    tb_note($sformatf(
            "shared releases: CLEAN_INV done %0d cycles after the release, first flush write-back at %0d, last parked miss at %0d, stash writes took at most %0d cycles",
            took,
            flush_wb_first,
            last_parked,
            stash_worst
            ));
    figure("flush_release_share_cycles", $sformatf("%0d", took), "cycles", "none");
    figure("flush_release_share_stash_write", $sformatf("%0d", stash_worst), "cycles", "none");
    if (flush_wb_first < 0 || flush_wb_first > last_parked)
      tb_error($sformatf(
               "the flush had no write-back entry until every parked miss had committed (last at %0d)",
               last_parked
               ));
    if (model_lines_of(1) != 0)
      tb_error($sformatf("%0d lines of partition 1 left after CLEAN_INV", model_lines_of(1)));
    every = victims;
    foreach (fresh[i]) every.push_back(fresh[i]);
    foreach (stash[i]) every.push_back(stash[i]);
    foreach (flushed[i]) begin
      string why;
      if (!memory_holds_image(flushed[i], why))
        tb_error($sformatf("memory does not hold flushed line %09h: %s", flushed[i], why));
    end
    check_memory_lines(every, "after the shared releases");
    cover_need(OUT_FLUSH_INV, "flush dropped lines");
    cover_need(OUT_PARK, "misses parked for write-back entries");
    cover_need(OUT_WR_HIT, "stash writes hit");
    check_counters();
  endtask

  `TB_TEST(flush_clean_inv_misses)
  `TB_TEST(flush_release_share)
  `TB_TEST(walker_pass_spacing)
