  // STRESS TESTS
  localparam string STRESS_TEST_NAMES = "stress_mshr stress_replay stress_resp stress_wb stress_wdata stress_errq stress_excl stress_mix error_flood stress_long_waits";

  // Replay entries per slice, from the park credit of the tag pipeline
  localparam int REPLAY_ENTRIES = 16;

  bit stress_stop;

  // WAITS
  task automatic wait_mshrs(int slice, int count, int limit = 4000);
    longint start;
    start = cycle;
    while (mshr_sure(slice) < count && cycle - start < limit) @(posedge clk);
    if (mshr_sure(slice) < count)
      tb_error(
        $sformatf(
        "slice %0d holds %0d open fetches, the test needs %0d", slice, mshr_sure(slice), count));
  endtask

  task automatic wait_parked(int slice, int count, int limit = 4000);
    longint start;
    start = cycle;
    while (parked_now[slice] < count && cycle - start < limit) @(posedge clk);
    if (parked_now[slice] < count)
      tb_error($sformatf(
               "slice %0d has %0d parked ops, the test needs %0d", slice, parked_now[slice], count
               ));
  endtask

  task automatic wait_op_parked(axi_txn t, int limit = 4000);
    longint start;
    start = cycle;
    while (!(t.ops[0].parked || t.ops[0].committed) && cycle - start < limit) @(posedge clk);
    if (!t.ops[0].parked)
      tb_error($sformatf("port %0d id %0d line %09h did not park", t.port, t.id, t.ops[0].line));
  endtask

  task automatic wait_op_committed(axi_txn t);
    foreach (t.ops[i]) while (!t.ops[i].committed) @(posedge clk);
  endtask

  // Let memory start exactly one held fill, so that MSHRs free one at a time
  task automatic release_one_fill();
    longint start;
    start = cycle;
    mem_hold_r = 0;
    while (m_rvalid == '0 && cycle - start < 2000) @(posedge clk);
    mem_hold_r = 1;
  endtask

  // Let memory start `count` more held fills, back to back, then hold again
  task automatic release_fills(int count);
    longint target;
    longint start;
    target = mem_fills_started + count;
    start = cycle;
    mem_hold_r = 0;
    while (mem_fills_started < target && cycle - start < 2000) @(posedge clk);
    mem_hold_r = 1;
  endtask

  // Replay order of the parked misses of one set over a run of release rounds.
  // Every release wakes every op that waits for an MSHR, so in each round the
  // ops still parked must replay first in the order they parked, and a miss
  // must never take an MSHR while an older parked miss of the group waits.
  function automatic void check_replay_rounds(line_op group[$], longint rounds[$]);
    longint first_park;
    first_park = -1;
    foreach (group[i])
    if (first_park < 0 || group[i].park_seq < first_park) first_park = group[i].park_seq;
    foreach (rounds[r]) begin
      longint finish;
      bit seen[longint];
      line_op firsts[$];
      string text;
      finish = (r + 1 < rounds.size()) ? rounds[r+1] : cycle;
      foreach (replay_log[k]) begin
        replay_rec rec = replay_log[k];
        bit member;
        member = 0;
        foreach (group[i]) if (group[i] == rec.op) member = 1;
        if (!member || rec.cycle < rounds[r] || rec.cycle >= finish || seen.exists(rec.op.park_seq))
          continue;
        seen[rec.op.park_seq] = 1;
        firsts.push_back(rec.op);
      end
      text = "";
      foreach (firsts[i]) text = {text, $sformatf(" %0d", firsts[i].park_seq - first_park)};
      tb_note($sformatf(
              "release round %0d at %0d: first replays by park order:%s", r, rounds[r], text));
      for (int i = 1; i < firsts.size(); i++) begin
        if (firsts[i].park_seq < firsts[i-1].park_seq) begin
          tb_error($sformatf(
                   "round %0d: parked miss of line %09h replayed ahead of the older woken miss of line %09h",
                   r,
                   firsts[i-1].line,
                   firsts[i].line
                   ));
        end
      end
    end
    foreach (replay_log[k]) begin
      replay_rec rec = replay_log[k];
      bit member;
      member = 0;
      foreach (group[i]) if (group[i] == rec.op) member = 1;
      if (!member || rec.outcome != OUT_RD_MISS) continue;
      foreach (group[i]) begin
        if (group[i].park_seq < rec.op.park_seq && (!group[i].committed || group[i].commit_cycle > rec.cycle)) begin
          tb_error($sformatf(
                   "parked miss of line %09h took an MSHR at %0d while the older parked miss of line %09h waited",
                   rec.op.line,
                   rec.cycle,
                   group[i].line
                   ));
        end
      end
    end
  endfunction

  // Wait until the slice has parked nothing new for a while
  task automatic wait_parks_settle(int slice, int quiet = 300);
    int last;
    do begin
      last = parked_now[slice];
      wait_cycles(quiet);
    end while (parked_now[slice] != last);
  endtask

  task automatic stress_knobs_off();
    set_backpressure(0);
    ready_hold_pct = 0;
    w_hold_pct = 0;
    mem_hold_r = 0;
    mem_hold_b = 0;
    mem_rd_err_pct = 0;
    mem_wr_err_pct = 0;
    set_latency(20, 40);
  endtask

  // Held write responses in waves, so that write-backs stay pending for forwards
  task automatic hold_b_waves(int period, int length);
    workers++;
    fork
      begin
        while (!stress_stop) begin
          wait_cycles(period);
          mem_hold_b = 1;
          wait_cycles(length);
          mem_hold_b = 0;
        end
        workers--;
      end
    join_none
  endtask

  // Dirty victim the next miss of the set would evict, if the model knows one
  function automatic bit next_dirty_victim(la_t line, logic [15:0] mask, output la_t victim);
    set_state s;
    int way;
    s = get_set(slice_of(line), set_of_line(line));
    way = choose_victim(s, mask);
    victim = '0;
    if (way < 0 || !s.valid[way] || !s.dirty[way] || s.pending[way]) return 0;
    victim = s.line[way];
    return 1;
  endfunction

  function automatic la_t absent_line(la_t pool[$]);
    for (int tries = 0; tries < 8; tries++) begin
      la_t line;
      line = pool[urange(0, pool.size()-1)];
      if (model_way(line) < 0 && !mshr_open.exists(line) && !wb_open.exists(line)) return line;
    end
    return pool[urange(0, pool.size()-1)];
  endfunction

  // Full-line write of a line the set does not hold, then a read of the dirty line it evicts
  task automatic evict_and_reread(int port, int reader, la_t pool[$], int part, logic [15:0] mask,
                                  ref axi_txn open_list[$]);
    axi_txn t;
    la_t target;
    la_t victim;
    target = absent_line(pool);
    t = line_write(port, urange(0, 3), target, part);
    submit(t);
    open_list.push_back(t);
    if (next_dirty_victim(target, mask, victim)) begin
      t = (chance(50)) ? line_read(reader, urange(0, 3), victim, part) :
        make_read(reader, urange(0, 3), {victim, 6'(8 * urange(0, 7))}, 0, 3, 1, part, 0);
      submit(t);
      open_list.push_back(t);
    end
  endtask

  // MSHR PRESSURE
  task automatic test_stress_mshr();
    la_t resident[$];
    la_t lines[$];
    axi_txn misses[$];
    axi_txn checks[$];
    longint worst;
    int slice;
    wait_init();
    cover_start();
    clear_peaks();
    slice = 2 % NSLICES;
    set_lines(slice, 300, 8, 80, resident);
    foreach (resident[i]) run_txn(line_read(i % NPORTS, 0, resident[i], 0));
    wait_quiet();
    for (int i = 0; i < 40; i++) lines.push_back(make_line(slice, 320 + i, 5));

    // Fills stay in memory until the hits below have been measured
    mem_hold_r = 1;
    mem_ready_gap = 30;
    mem_valid_gap = 20;
    set_latency(300, 500);

    // Primary misses from every port, the last four are partial writes
    for (int i = 0; i < 24; i++) begin
      axi_txn t;
      if (i >= 20) t = partial_write(i % NPORTS, 40 + i % 4, lines[i], 8 * (i % 8), 8, 0);
      else t = line_read(i % NPORTS, 8 + i % 8, lines[i], 0);
      submit(t);
      misses.push_back(t);
    end
    wait_mshrs(slice, NMSHR);

    // Five more reads on each of three lines: three join, two park on the full list
    for (int i = 0; i < 3; i++) begin
      for (int k = 0; k < 5; k++) begin
        axi_txn t;
        t = make_read((i + k + 1) % NPORTS, 16 + k, {lines[i], 6'(8 * k)}, 0, 3, 1, 0, 0);
        submit(t);
        misses.push_back(t);
      end
    end

    // Write merges, a read joining behind them, then a write that must park
    for (int i = 20; i < 22; i++) begin
      axi_txn t;
      for (int k = 0; k < 2; k++) begin
        t = partial_write((i + k + 1) % NPORTS, 24 + k, lines[i], 16 + 8 * k, 8, 0);
        submit(t);
        misses.push_back(t);
        wait_op_committed(t);
      end
      t = line_read((i + 3) % NPORTS, 26, lines[i], 0);
      submit(t);
      misses.push_back(t);
      wait_op_committed(t);
      t = partial_write((i + 2) % NPORTS, 27, lines[i], 48, 8, 0);
      submit(t);
      misses.push_back(t);
      wait_op_parked(t);
    end

    // Primaries with no MSHR left
    for (int i = 24; i < 28; i++) begin
      misses.push_back(line_read(i % NPORTS, 28 + i % 4, lines[i], 0));
      submit(misses[$]);
    end
    wait_parked(slice, 12);

    // Hits to the same slice keep flowing while misses park
    worst = 0;
    for (int round = 0; round < 2; round++) begin
      axi_txn hits[$];
      foreach (resident[i]) begin
        axi_txn t;
        t = (round == 0) ? line_read(i % NPORTS, 1, resident[i], 0) :
          make_read((i + 1) % NPORTS, 2, {resident[i], 6'(8 * (i % 8))}, 0, 3, 1, 0, 0);
        submit(t);
        hits.push_back(t);
      end
      foreach (hits[i]) begin
        wait_txn(hits[i]);
        if (hits[i].t_done - hits[i].t_addr > worst) worst = hits[i].t_done - hits[i].t_addr;
        if (hits[i].ops[0].outcome != int'(OUT_RD_HIT))
          tb_error($sformatf("resident line %09h did not hit", hits[i].ops[0].line));
      end
      if (parked_now[slice] == 0) tb_error("no op stayed parked while the hits were measured");
    end
    tb_note($sformatf(
            "hits behind %0d parked ops and %0d open fetches took at most %0d cycles",
            parked_now[slice],
            mshr_sure(
              slice
            ),
            worst
            ));
    if (worst > 200) tb_error($sformatf("hits waited %0d cycles behind parked misses", worst));

    // Past every MSHR and the replay queue, then release memory
    for (int i = 28; i < 40; i++) begin
      misses.push_back(line_read(i % NPORTS, 32 + i % 8, lines[i], 0));
      submit(misses[$]);
    end
    wait_cycles(200);
    mem_hold_r = 0;
    wait_all(misses);
    stress_knobs_off();

    foreach (lines[i]) begin
      checks.push_back(line_read((i + 1) % NPORTS, 3, lines[i], 0));
      submit(checks[$]);
    end
    wait_all(checks);
    wait_quiet();
    check_counters();
    tb_note($sformatf(
            "peaks: %0d MSHRs, %0d targets, %0d parked, %0d parks on a full target list",
            mshr_peak[slice],
            target_peak,
            parked_peak[slice],
            full_list_parks
            ));
    if (mshr_peak[slice] < NMSHR)
      tb_error($sformatf("only %0d MSHRs of slice %0d were busy at once", mshr_peak[slice], slice));
    if (target_peak < 4)
      tb_error($sformatf("no MSHR reached four targets, at most %0d", target_peak));
    if (full_list_parks == 0) tb_error("no read parked on a full target list");
    cover_need(OUT_RD_MERGE, "read joined an open fetch");
    cover_need(OUT_WR_MERGE, "write merged into an open fetch");
    cover_need(OUT_PARK, "misses parked with every MSHR busy");
  endtask

  // REPLAY QUEUE
  task automatic test_stress_replay();
    la_t resident[$];
    axi_txn blockers[$];
    axi_txn group[$];
    axi_txn behind[$];
    axi_txn flood[$];
    axi_txn checks[$];
    line_op order[$];
    axi_txn probe;
    int slice;
    wait_init();
    cover_start();
    clear_peaks();
    slice = 3 % NSLICES;
    set_lines(slice, 210, 4, 90, resident);
    foreach (resident[i]) run_txn(line_read(0, 0, resident[i], 0));
    wait_quiet();

    // AGE ORDER
    // Eight misses to one set park behind 24 held fills, and later ops on two
    // of their lines park behind them. Only the group competes for MSHRs.
    // Fills are let through one at a time and far apart, because every MSHR
    // release wakes every waiting op, and an op woken early by one release can
    // replay ahead of an older op woken by the next.
    mem_hold_r = 1;
    set_latency(40, 80);
    for (int i = 0; i < NMSHR; i++) begin
      blockers.push_back(line_read(i % NPORTS, 20 + i % 8, make_line(slice, 400 + i, 11), 0));
      submit(blockers[$]);
    end
    wait_mshrs(slice, NMSHR);
    for (int i = 0; i < 8; i++) begin
      group.push_back(line_read(i % NPORTS, 30 + i, make_line(slice, 60, 20 + i), 0));
      submit(group[$]);
      wait_cycles(urange(0, 6));
    end
    wait_parked(slice, 8);
    for (int i = 0; i < 2; i++) begin
      la_t line;
      line = group[i].ops[0].line;
      behind.push_back(partial_write((i + 1) % NPORTS, 50, line, 8 * i, 8, 0));
      behind.push_back(line_read((i + 2) % NPORTS, 51, line, 0));
      behind.push_back(line_write((i + 3) % NPORTS, 52, line, 0));
      foreach (behind[k]) if (behind[k].t_submit < 0) submit(behind[k]);
    end
    wait_parked(slice, 14);
    for (int step = 0; step < 2 * NMSHR; step++) begin
      bit waiting;
      waiting = 0;
      foreach (group[i]) if (!group[i].ops[0].committed) waiting = 1;
      if (!waiting) break;
      release_one_fill();
      wait_cycles(200);
    end
    mem_hold_r = 0;
    wait_all(blockers);
    wait_all(group);
    wait_all(behind);

    // Misses of one set leave the queue in the order they parked
    foreach (group[i]) begin
      if (!group[i].ops[0].parked)
        tb_error($sformatf("miss of line %09h did not park", group[i].ops[0].line));
      else order.push_back(group[i].ops[0]);
    end
    order.sort(op) with (op.park_seq);
    for (int i = 1; i < order.size(); i++) begin
      if (order[i].commit_cycle <= order[i-1].commit_cycle) begin
        tb_error($sformatf(
                 "line %09h parked after line %09h but committed at %0d, not after %0d",
                 order[i].line,
                 order[i-1].line,
                 order[i].commit_cycle,
                 order[i-1].commit_cycle
                 ));
      end
    end
    wait_quiet();

    // RELEASE ROUNDS
    // Twelve more misses of one set park behind 24 held fills. Fills are then
    // let through in rounds: three back to back, two started one cycle apart,
    // two started four cycles apart, then six back to back. The replay order
    // is checked from the commit records of each round.
    begin
      axi_txn blocked[$];
      axi_txn waiting[$];
      line_op members[$];
      longint rounds[$];
      mem_hold_r = 1;
      for (int i = 0; i < NMSHR; i++) begin
        blocked.push_back(line_read(i % NPORTS, 20 + i % 8, make_line(slice, 600 + i, 13), 0));
        submit(blocked[$]);
      end
      wait_mshrs(slice, NMSHR);
      replay_log.delete();
      replay_log_on = 1;
      for (int i = 0; i < 12; i++) begin
        waiting.push_back(line_read(i % NPORTS, 30 + i, make_line(slice, 62, 40 + i), 0));
        submit(waiting[$]);
        wait_cycles(urange(0, 6));
      end
      wait_parked(slice, 12);
      wait_parks_settle(slice);
      for (int round = 0; round < 4 * NMSHR; round++) begin
        bit left;
        left = 0;
        foreach (waiting[i]) if (!waiting[i].ops[0].committed) left = 1;
        if (!left) break;
        rounds.push_back(cycle);
        case (round % 4)
          0: release_fills(3);
          1: begin
            release_fills(1);
            wait_cycles(1);
            release_fills(1);
          end
          2: begin
            release_fills(1);
            wait_cycles(4);
            release_fills(1);
          end
          default: release_fills(6);
        endcase
        wait_cycles(400);
      end
      mem_hold_r = 0;
      wait_all(blocked);
      wait_all(waiting);
      replay_log_on = 0;
      foreach (waiting[i]) begin
        if (!waiting[i].ops[0].parked)
          tb_error($sformatf("miss of line %09h did not park", waiting[i].ops[0].line));
        else members.push_back(waiting[i].ops[0]);
      end
      check_replay_rounds(members, rounds);
      wait_quiet();
    end

    // FULL QUEUE
    // More misses than MSHRs and replay entries together; the rest wait at T0.
    mem_hold_r = 1;
    blockers.delete();
    for (int i = 0; i < NMSHR; i++) begin
      blockers.push_back(line_read(i % NPORTS, 20 + i % 8, make_line(slice, 430 + i, 12), 0));
      submit(blockers[$]);
    end
    wait_mshrs(slice, NMSHR);
    for (int i = 0; i < 40; i++) begin
      flood.push_back(line_read(i % NPORTS, 40 + i % 8, make_line(slice, 500 + i, 12), 0));
      submit(flood[$]);
    end
    wait_parks_settle(slice);
    tb_note($sformatf(
            "replay queue of slice %0d holds %0d ops, peak %0d",
            slice,
            parked_now[slice],
            parked_peak[slice]
            ));
    if (parked_peak[slice] != REPLAY_ENTRIES) begin
      tb_error($sformatf(
               "at most %0d ops parked at once in slice %0d, the replay queue has %0d entries",
               parked_peak[slice],
               slice,
               REPLAY_ENTRIES
               ));
    end

    // A hit must wait at T0 while every replay entry is taken
    probe = line_read(NPORTS - 1, 60, resident[0], 0);
    submit(probe);
    wait_cycles(300);
    if (parked_now[slice] == REPLAY_ENTRIES && probe.ops[0].committed)
      tb_error("a new request committed while the replay queue was full");
    mem_hold_r = 0;
    wait_all(blockers);
    wait_all(flood);
    wait_txn(probe);
    for (int i = 0; i < 40; i++) begin
      checks.push_back(line_read((i + 1) % NPORTS, 4, make_line(slice, 500 + i, 12), 0));
      submit(checks[$]);
    end
    wait_all(checks);
    wait_quiet();
    check_counters();
    cover_need(OUT_PARK, "misses parked with every MSHR busy");
  endtask

  // RESPONSE BACKPRESSURE
  // Every port reads hits, misses, merges and forwards with its R and B channels stalled in long runs.
  int resp_outcomes[NPORTS][32];

  task automatic resp_port(int port, int count, la_t pool[$], la_t resident[$]);
    axi_txn open_list[$];
    axi_txn all[$];
    for (int n = 0; n < count; n++) begin
      int kind;
      int id;
      int first;
      la_t line;
      axi_txn t;
      while (open_count(open_list) >= 12) @(posedge clk);
      first = open_list.size();
      kind = urange(0, 99);
      id = urange(0, 3);
      if (kind < 25) begin
        line = resident[urange(0, resident.size() - 1)];
        t = chance(50) ? line_read(port, id, line, 2) : make_read(port, id, {line, 6'(8 * urange(0, 3))}, urange(0, 3), 3, 1, 2, 0);
        submit(t);
        open_list.push_back(t);
      end else if (kind < 45) begin
        line = pool[urange(0, pool.size() - 1)];
        t = chance(50) ? line_read(port, id, line, 1) : make_read(port, id, {line, 6'(8 * urange(0, 7))}, 0, 3, 1, 1, 0);
        submit(t);
        open_list.push_back(t);
      end else if (kind < 60) begin
        // Two reads of one line on different IDs, the second likely joins the fetch
        line = absent_line(pool);
        t = line_read(port, id, line, 1);
        submit(t);
        open_list.push_back(t);
        t = make_read(port, id + 4, {line, 6'(32)}, 0, 3, 1, 1, 0);
        submit(t);
        open_list.push_back(t);
      end else if (kind < 80) begin
        line = pool[urange(0, pool.size() - 1)];
        t = chance(50) ? line_write(port, id, line, 1) : partial_write(port, id, line, 8 * urange(0, 7), 8, 1);
        submit(t);
        open_list.push_back(t);
      end else begin
        evict_and_reread(port, port, pool, 1, 16'h000F, open_list);
      end
      for (int i = first; i < open_list.size(); i++) all.push_back(open_list[i]);
      if (chance(10)) wait_cycles(urange(1, 20));
    end
    wait_all(open_list);
    foreach (all[i]) begin
      if (all[i].write) continue;
      foreach (all[i].ops[j])
      if (all[i].ops[j].outcome >= 0) resp_outcomes[port][all[i].ops[j].outcome]++;
    end
  endtask

  task automatic test_stress_resp();
    la_t pool[$];
    la_t resident[$];
    int count;
    wait_init();
    cover_start();
    clear_peaks();
    count = knob("bursts", 400);
    slc_part_set(1, 16'h000F);
    slc_part_set(2, 16'hFF00);
    slc_commit();
    for (int slice = 0; slice < NSLICES && slice < 2; slice++) begin
      set_lines(slice, 77 + slice, 12, 30, pool);
      set_lines(slice, 79, 8, 30, resident);
    end
    foreach (resident[i]) run_txn(line_read(i % NPORTS, 0, resident[i], 2));
    wait_quiet();

    set_latency(40, 300);
    mem_ready_gap = 10;
    req_valid_gap = 10;
    req_ready_gap = 15;
    ready_hold_pct = 4;
    ready_hold_max = 80;
    stress_stop = 0;
    hold_b_waves(400, 150);
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            resp_port(p, count, pool, resident);
            workers--;
          end
        join_none
      end
    join
    while (workers > 1) @(posedge clk);
    stress_stop = 1;
    wait_workers();
    stress_knobs_off();
    wait_quiet();
    check_counters();

    for (int port = 0; port < NPORTS; port++) begin
      tb_note($sformatf(
              "port %0d reads: %0d hits, %0d misses, %0d merges, %0d forwards",
              port,
              resp_outcomes[port][OUT_RD_HIT],
              resp_outcomes[port][OUT_RD_MISS],
              resp_outcomes[port][OUT_RD_MERGE],
              resp_outcomes[port][OUT_RD_FORWARD]
              ));
      if (resp_outcomes[port][OUT_RD_HIT] == 0 || resp_outcomes[port][OUT_RD_MISS] == 0 ||
          resp_outcomes[port][OUT_RD_MERGE] == 0 || resp_outcomes[port][OUT_RD_FORWARD] == 0) begin
        tb_error(
          $sformatf(
          "port %0d was not answered from every source (hit, fill, target list and forward)", port
          ));
      end
    end
  endtask

  // WRITE-BACK PRESSURE
  task automatic wb_port(int port, int count, la_t pool[$]);
    axi_txn open_list[$];
    for (int n = 0; n < count; n++) begin
      int kind;
      la_t line;
      axi_txn t;
      while (open_count(open_list) >= 8) @(posedge clk);
      kind = urange(0, 99);
      if (kind < 55) begin
        evict_and_reread(port, (port + 1) % NPORTS, pool, 1, 16'h0003, open_list);
      end else if (kind < 75) begin
        t = line_write(port, urange(0, 3), pool[urange(0, pool.size()-1)], 1);
        submit(t);
        open_list.push_back(t);
      end else if (kind < 90) begin
        t =
          partial_write(port, urange(0, 3), pool[urange(0, pool.size()-1)], 8 * urange(0, 7), 8, 1);
        submit(t);
        open_list.push_back(t);
      end else begin
        t = line_read(port, urange(4, 7), pool[urange(0, pool.size()-1)], 1);
        submit(t);
        open_list.push_back(t);
      end
    end
    wait_all(open_list);
  endtask

  task automatic test_stress_wb();
    la_t pool[$];
    int slice;
    int count;
    wait_init();
    cover_start();
    clear_peaks();
    slice = 0;
    count = knob("bursts", 200);
    slc_part_set(1, 16'h0003);
    slc_commit();
    for (int set = 0; set < 8; set++) set_lines(slice, 100 + set, 10, 40, pool);

    // Slow write responses and a busy memory write channel
    set_latency(200, 400);
    mem_ready_gap = 40;
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            wb_port(p, count, pool);
            workers--;
          end
        join_none
      end
    join
    wait_workers();
    set_latency(20, 60);
    mem_ready_gap = 0;

    slc_flush(PARTID, CLEAN, 1);
    slc_wait_idle();
    wait_quiet();
    foreach (pool[i]) begin
      string why;
      if (!memory_holds_image(pool[i], why))
        tb_error($sformatf("memory does not hold line %09h after the flush: %s", pool[i], why));
    end
    tb_note($sformatf(
            "at most %0d write-back entries of slice %0d busy at once", wb_peak[slice], slice));
    if (wb_peak[slice] < NWB)
      tb_error($sformatf(
               "only %0d of the %0d write-back entries were busy at once", wb_peak[slice], NWB));
    check_counters();
    cover_need(OUT_RD_FORWARD, "read forwarded from a pending write-back");
    cover_need(OUT_PARK, "op parked on a pending write-back or a full buffer");
    cover_need(OUT_WR_MISS_FULL, "full-line write evicting a dirty line");
  endtask

  // WRITE DATA BUFFER
  task automatic wdata_port(int port, int count, la_t pool[$]);
    axi_txn open_list[$];
    for (int n = 0; n < count; n++) begin
      la_t line;
      axi_txn t;
      int id;
      while (open_count(open_list) >= 6) @(posedge clk);
      line = pool[urange(0, pool.size() - 1)];
      id = urange(0, 3);
      case (urange(
        0, 4
      ))
        0: t = line_write(port, id, line, 1);
        1: t = make_write(port, id, {line, 6'(BUS_BYTES * urange(1, MEM_BEATS - 1))}, MEM_BEATS - 1, BUS_SIZE, 2, 1, 0);
        2: t = partial_write(port, id, line, 8 * urange(0, 7), 8, 1);
        3: t = make_write(port, id, {line, 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, 1, 0, 0, 1);
        default: t = make_write(port, id, {line, 6'(8 * urange(0, 4))}, 3, 3, 1, 1, 0);
      endcase
      submit(t);
      open_list.push_back(t);

      // A second partial write of the line from another port, likely merged into its fetch
      if (chance(25)) begin
        t = partial_write((port + 2) % NPORTS, 8 + id, line, 8 * urange(0, 7), 8, 1);
        submit(t);
        open_list.push_back(t);
      end

      // A read of the same line from the next port, right behind
      if (chance(50)) begin
        wait_cycles(urange(0, 2));
        t = chance(50) ? line_read((port + 1) % NPORTS, 4 + id, line, 1) :
          make_read((port + 1) % NPORTS, 4 + id, {line, 6'(8 * urange(0, 7))}, 0, 3, 1, 1, 0);
        submit(t);
        open_list.push_back(t);
      end
    end
    wait_all(open_list);
  endtask

  task automatic test_stress_wdata();
    la_t pool[$];
    la_t warm[$];
    int slice;
    int count;
    wait_init();
    cover_start();
    slice = 1 % NSLICES;
    count = knob("bursts", 150);
    slc_part_set(1, 16'h0003);
    slc_commit();
    for (int set = 0; set < 4; set++) set_lines(slice, 120 + set, 4, 50, pool);
    foreach (pool[i]) if (i % 2 == 0) warm.push_back(pool[i]);
    foreach (warm[i]) run_txn(line_write(i % NPORTS, 0, warm[i], 1));
    wait_quiet();

    set_latency(30, 120);
    req_valid_gap = 10;
    w_hold_pct = 8;
    w_hold_max = 16;
    mem_ready_gap = 10;
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            wdata_port(p, count, pool);
            workers--;
          end
        join_none
      end
    join
    wait_workers();
    stress_knobs_off();
    foreach (pool[i]) run_txn(line_read(i % NPORTS, 9, pool[i], 1));
    wait_quiet();
    check_counters();
    cover_need(OUT_WR_HIT, "write hit");
    cover_need(OUT_WR_MISS_FULL, "full-line write miss");
    cover_need(OUT_WR_MISS_PARTIAL, "partial write miss with fetch and merge");
    cover_need(OUT_WR_MERGE, "write merged into an open fetch");
  endtask

  // ERROR QUEUES
  typedef struct {
    int kind;
    int slice;
    int set;
    int way;
    la_t line;
  } err_rec_t;

  // Plants in a fresh group of sets and returns the errors that the next traffic will report
  task automatic plant_burst(int round, int slice, ref err_rec_t expected[$], ref axi_txn early[$],
                             ref axi_txn late[$]);
    int base;
    la_t line;
    la_t lines[$];
    la_t victim;
    err_rec_t rec;
    base = 600 + 16 * round;

    // Three correctable and one uncorrectable data error
    set_lines(slice, base, 4, 7, lines);
    foreach (lines[i]) run_txn(line_write(0, 1, lines[i], 0));
    wait_quiet();
    foreach (lines[i]) begin
      plant_data_error(lines[i], (2 * i + 1) % 8, (i == 3) ? 2 : 1);
      rec = '{
        kind: (i == 3) ? 4 : 3,
        slice: slice,
        set: base,
        way: model_way(lines[i]),
        line: lines[i]
      };
      expected.push_back(rec);
      late.push_back(line_read(i % NPORTS, 2, lines[i], 0));
    end

    // A correctable tag error
    line = make_line(slice, base + 1, 7);
    run_txn(line_read(0, 1, line, 0));
    wait_quiet();
    plant_tag_error(slice, base + 1, model_way(line), 1);
    rec = '{kind: 1, slice: slice, set: base + 1, way: model_way(line), line: '0};
    expected.push_back(rec);
    late.push_back(line_read(1 % NPORTS, 2, line, 0));

    // Two failed fills
    for (int i = 0; i < 2; i++) begin
      line = make_line(slice, base + 2 + i, 7);
      forced_rd_err[line] = 2 + i;
      rec = '{kind: 6, slice: slice, set: base + 2 + i, way: -1, line: line};
      expected.push_back(rec);
      early.push_back(line_read((i + 2) % NPORTS, 3, line, 0));
    end

    // A dirty line of partition 1 evicted into a write-back that fails
    victim = make_line(slice, base + 4, 7);
    run_txn(line_write(0, 1, victim, 1));
    wait_quiet();
    forced_wr_err[victim] = 2;
    rec = '{kind: 5, slice: slice, set: base + 4, way: -1, line: victim};
    expected.push_back(rec);
    early.push_back(line_read(NPORTS - 1, 3, make_line(slice, base + 4, 8), 1));
  endtask

  // Fills and write-backs fail about when the hit reads find their ECC errors
  task automatic error_burst(int round, int slices[$], ref err_rec_t expected[$],
                             ref longint counts[6]);
    axi_txn early[$];
    axi_txn late[$];
    expected.delete();
    foreach (slices[i]) plant_burst(round, slices[i], expected, early, late);
    set_latency(100, 100);
    foreach (early[i]) submit(early[i]);
    wait_cycles(95);
    foreach (late[i]) submit(late[i]);
    wait_all(early);
    wait_all(late);
    wait_quiet();
    wait_cycles(100);
    foreach (expected[i]) begin
      case (expected[i].kind)
        1: counts[COUNT_TAG_CE]++;
        3: counts[COUNT_DATA_CE]++;
        4: counts[COUNT_DATA_UE]++;
        5: counts[COUNT_WB]++;
        default: counts[COUNT_FILL]++;
      endcase
    end
  endtask

  function automatic bit log_matches(err_log_t log, err_rec_t rec);
    if (!log.valid || log.kind != rec.kind || log.slice != rec.slice) return 0;
    if (log.fatal != (rec.kind == 2 || rec.kind == 5)) return 0;
    if (rec.kind <= 4 && (log.set != rec.set || log.way != rec.way)) return 0;
    if (rec.kind != 1 && log.line != rec.line) return 0;
    return 1;
  endfunction

  task automatic check_err_counts(longint counts[6], string when);
    for (int kind = 0; kind < 6; kind++) begin
      longint value;
      slc_err_count(kind, value);
      if (value != counts[kind])
        tb_error($sformatf(
                 "%s: ERR_COUNT%0d reads %0d, expected %0d", when, kind, value, counts[kind]));
    end
  endtask

  task automatic test_stress_errq();
    int slices[$];
    err_rec_t expected[$];
    err_rec_t leader;
    longint counts[6];
    err_log_t log;
    logic [31:0] value;
    la_t lines[$];
    bit found;
    wait_init();
    slices.push_back(0);
    if (NSLICES > 2) slices.push_back(3);
    slices.push_back(NSLICES - 1);
    slc_part_set(1, 16'h0001);
    slc_commit();
    foreach (counts[i]) counts[i] = 0;

    // One logged error first
    set_lines(0, 590, 1, 7, lines);
    run_txn(line_write(0, 1, lines[0], 0));
    wait_quiet();
    plant_data_error(lines[0], 2, 1);
    run_txn(line_read(1 % NPORTS, 2, lines[0], 0));
    wait_quiet();
    wait_cycles(10);
    counts[COUNT_DATA_CE]++;
    leader = '{kind: 3, slice: 0, set: 590, way: model_way(lines[0]), line: lines[0]};
    slc_err_log(log);
    if (!log_matches(log, leader) || log.overflow || log.lost != 0) begin
      tb_error($sformatf(
               "first error: log valid %0d kind %0d slice %0d set %0d way %0d line %09h overflow %0d lost %0d",
               log.valid,
               log.kind,
               log.slice,
               log.set,
               log.way,
               log.line,
               log.overflow,
               log.lost
               ));
    end

    // A burst from several slices and sources finds the log full
    error_burst(0, slices, expected, counts);
    slc_err_log(log);
    if (!log_matches(log, leader)) tb_error("the burst replaced the first error in the log");
    if (!log.overflow || log.lost != expected.size()) begin
      tb_error($sformatf(
               "after %0d further errors the log shows overflow %0d lost %0d",
               expected.size(),
               log.overflow,
               log.lost
               ));
    end
    check_err_counts(counts, "full log");
    slc_irq_status(value);
    if (value[5:0] != 6'h3D) tb_error($sformatf("IRQ_STATUS reads %02h, expected 3D", value[7:0]));
    if (!irq) tb_error("irq_o low after a write-back error");

    // The same burst into an empty log keeps one of its errors
    slc_irq_clear(32'hFF);
    slc_err_clear();
    error_burst(1, slices, expected, counts);
    slc_err_log(log);
    found = 0;
    foreach (expected[i]) if (log_matches(log, expected[i])) found = 1;
    if (!found) begin
      tb_error($sformatf(
               "log holds kind %0d slice %0d set %0d way %0d line %09h, none of the burst's errors",
               log.kind,
               log.slice,
               log.set,
               log.way,
               log.line
               ));
    end
    if (!log.overflow || log.lost != expected.size() - 1) begin
      tb_error($sformatf(
               "after a burst of %0d errors the log shows overflow %0d lost %0d",
               expected.size(),
               log.overflow,
               log.lost
               ));
    end
    check_err_counts(counts, "second burst");
    slc_irq_clear(32'hFF);
    slc_err_clear();
    stress_knobs_off();
    check_counters();
  endtask

  // ERROR FLOOD
  typedef struct {
    axi_txn txn;
    int resp;
  } flood_read_t;

  // Plants errors in a fresh group of sets of one slice. Each of 64 sets holds a line with
  // uncorrectable words in both 32 B beats and one bad tag entry, a CE on that line or a UE
  // on a clean line of its own, and a few sets also hold a line with one correctable word.
  // The first read of such a set gives a tag event and two data events in two cycles, more
  // than the slice can report. Failed fills and write-backs add the other two sources.
  task automatic flood_plant(int round, int slice, ref err_rec_t expected[$], ref la_t firsts[$],
                             ref la_t lines[$], ref la_t ue_lines[$], ref la_t fills[$],
                             ref la_t victims[$], ref la_t evictors[$]);
    int base;
    int words[4] = '{0, 3, 4, 7};
    la_t tag_ue_lines[$];
    la_t ce_lines[$];
    axi_txn setup[$];
    err_rec_t rec;
    base = 200 + 128 * round;
    firsts.delete();
    lines.delete();
    ue_lines.delete();
    fills.delete();
    victims.delete();
    evictors.delete();

    // Dirty lines with data errors, clean lines for the tag UEs, dirty victims
    for (int i = 0; i < 64; i++) begin
      firsts.push_back(make_line(slice, base + i, 11));
      ue_lines.push_back(firsts[i]);
      lines.push_back(firsts[i]);
      if (i % 16 == 1) begin
        ce_lines.push_back(make_line(slice, base + i, 12));
        lines.push_back(ce_lines[$]);
      end
      if (i % 16 == 0) begin
        tag_ue_lines.push_back(make_line(slice, base + i, 13));
        lines.push_back(tag_ue_lines[$]);
      end
    end
    foreach (ue_lines[i]) setup.push_back(line_write(i % NPORTS, 1, ue_lines[i], 0));
    foreach (ce_lines[i]) setup.push_back(line_write(i % NPORTS, 1, ce_lines[i], 0));
    foreach (tag_ue_lines[i]) setup.push_back(line_read(i % NPORTS, 1, tag_ue_lines[i], 0));
    for (int k = 0; k < 8; k++) begin
      victims.push_back(make_line(slice, base + 96 + k, 15));
      evictors.push_back(make_line(slice, base + 96 + k, 16));
      setup.push_back(line_write(k % NPORTS, 1, victims[k], 1));
    end
    foreach (setup[i]) submit(setup[i]);
    wait_all(setup);
    wait_quiet();

    // Bad words 0 and 3 of the lower beat and 4 and 7 of the upper beat, so that every 16 B
    // transfer of slc2 touches one
    foreach (ue_lines[i]) begin
      foreach (words[w]) plant_data_error(ue_lines[i], words[w], 2);
      rec = '{
        kind: 4,
        slice: slice,
        set: set_of_line(ue_lines[i]),
        way: model_way(ue_lines[i]),
        line: ue_lines[i]
      };
      expected.push_back(rec);
    end
    foreach (ce_lines[i]) begin
      int word;
      word = (i % 2 == 0) ? 2 : 5;
      plant_data_error(ce_lines[i], word, 1);
      plant_data_ce(ce_lines[i], word);
      rec = '{
        kind: 3,
        slice: slice,
        set: set_of_line(ce_lines[i]),
        way: model_way(ce_lines[i]),
        line: ce_lines[i]
      };
      expected.push_back(rec);
    end

    // One bad tag entry per set
    for (int i = 0; i < 64; i++) begin
      la_t line;
      bit uncorrectable;
      uncorrectable = (i % 16 == 0);
      line = uncorrectable ? tag_ue_lines[i/16] : firsts[i];
      rec = '{kind: uncorrectable ? 2 : 1, slice: slice, set: base + i, way: model_way(line), line: '0};
      expected.push_back(rec);
      plant_tag_error(slice, base + i, model_way(line), uncorrectable ? 2 : 1);
    end

    // Fills and write-backs answered with an error
    for (int j = 0; j < 16; j++) begin
      fills.push_back(make_line(slice, base + 64 + j, 14));
      forced_rd_err[fills[j]] = 2 + j % 2;
      rec = '{kind: 6, slice: slice, set: base + 64 + j, way: -1, line: fills[j]};
      expected.push_back(rec);
    end
    foreach (victims[k]) begin
      forced_wr_err[victims[k]] = 2 + k % 2;
      rec = '{kind: 5, slice: slice, set: base + 96 + k, way: -1, line: victims[k]};
      expected.push_back(rec);
    end
  endtask

  function automatic void flood_shuffle(ref la_t lines[$]);
    for (int i = lines.size() - 1; i > 0; i--) begin
      int j;
      la_t keep;
      j = urange(0, i);
      keep = lines[i];
      lines[i] = lines[j];
      lines[j] = keep;
    end
  endfunction

  // The tag and data error kinds name their set and way, and only the data and memory
  // response kinds name their line
  function automatic bit flood_log_matches(err_log_t log, err_rec_t rec);
    if (!log.valid || log.kind != rec.kind || log.slice != rec.slice) return 0;
    if (log.fatal != (rec.kind == 2 || rec.kind == 5)) return 0;
    if (rec.kind <= 4 && (log.set != rec.set || log.way != rec.way)) return 0;
    if (rec.kind >= 3 && log.line != rec.line) return 0;
    if ((rec.kind <= 4) != (log.syndrome != 0)) return 0;
    return 1;
  endfunction

  function automatic void flood_expect_resp(flood_read_t r);
    if (r.txn.rresp.size() != r.txn.beats())
      tb_error($sformatf(
               "port %0d line %09h returned %0d beats of %0d",
               r.txn.port,
               r.txn.addr[39:6],
               r.txn.rresp.size(),
               r.txn.beats()
               ));
    foreach (r.txn.rresp[beat]) begin
      if (r.txn.rresp[beat] != r.resp) begin
        tb_error($sformatf(
                 "port %0d line %09h beat %0d RRESP %0d, expected %0d",
                 r.txn.port,
                 r.txn.addr[39:6],
                 beat,
                 r.txn.rresp[beat],
                 r.resp
                 ));
        break;
      end
    end
  endfunction

  function automatic void flood_read(int port, int id, la_t line, int part, int resp,
                                     ref flood_read_t reads[$]);
    flood_read_t r;
    r.txn = line_read(port, id, line, part);
    r.resp = resp;
    reads.push_back(r);
    submit(r.txn);
  endfunction

  // Holds the misses in memory, starts one read of each set spread over the ports and then
  // every port's two reads of every line, and lets memory answer while the first reads are
  // still under way. Returns the number of events due of each kind.
  task automatic flood_run(int round, int slice, output longint due[6], ref err_rec_t expected[$]);
    la_t firsts[$];
    la_t lines[$];
    la_t ue_lines[$];
    la_t fills[$];
    la_t victims[$];
    la_t evictors[$];
    bit ue_line[la_t];
    flood_read_t reads[$];
    longint ce_before;
    longint ue_before;
    expected.delete();
    flood_plant(round, slice, expected, firsts, lines, ue_lines, fills, victims, evictors);
    foreach (ue_lines[i]) ue_line[ue_lines[i]] = 1;
    ce_before = data_ce_events;
    ue_before = data_ue_events;
    set_latency(60, 60);
    mem_hold_r = 1;
    mem_hold_b = 1;

    foreach (fills[j])
      flood_read(j % NPORTS, 40 + j % 8, fills[j], 0, forced_rd_err[fills[j]], reads);
    foreach (evictors[k]) flood_read(k % NPORTS, 48 + k % 4, evictors[k], 1, 0, reads);
    wait_mshrs(slice, fills.size() + evictors.size());
    flood_shuffle(firsts);
    foreach (firsts[n]) flood_read(n % NPORTS, 20 + n % 8, firsts[n], 0, 2, reads);
    for (int pass = 0; pass < 2; pass++) begin
      la_t order[NPORTS][$];
      for (int port = 0; port < NPORTS; port++) begin
        order[port] = lines;
        flood_shuffle(order[port]);
      end
      foreach (lines[n]) begin
        for (int port = 0; port < NPORTS; port++) begin
          flood_read(port, n % 16, order[port][n], 0, ue_line.exists(order[port][n]) ? 2 : 0,
                     reads);
        end
      end
    end
    wait_cycles(60);
    mem_hold_r = 0;
    mem_hold_b = 0;
    foreach (reads[i]) wait_txn(reads[i].txn);
    wait_quiet();
    wait_cycles(100);
    foreach (reads[i]) flood_expect_resp(reads[i]);
    foreach (fills[j]) begin
      if (forced_rd_err.exists(fills[j]))
        tb_error($sformatf("line %09h was never fetched", fills[j]));
    end
    foreach (victims[k]) begin
      if (forced_wr_err.exists(victims[k]))
        tb_error($sformatf("line %09h was never written back", victims[k]));
    end

    foreach (due[kind]) due[kind] = 0;
    foreach (expected[i]) begin
      if (expected[i].kind == 1) due[COUNT_TAG_CE]++;
      if (expected[i].kind == 2) due[COUNT_TAG_UE]++;
      if (expected[i].kind == 5) due[COUNT_WB]++;
      if (expected[i].kind == 6) due[COUNT_FILL]++;
    end
    due[COUNT_DATA_CE] = data_ce_events - ce_before;
    due[COUNT_DATA_UE] = data_ue_events - ue_before;
    tb_note($sformatf(
            "flood %0d: %0d reads, events due: tag CE %0d, tag UE %0d, data CE %0d, data UE %0d, fill %0d, write-back %0d",
            round,
            reads.size(),
            due[COUNT_TAG_CE],
            due[COUNT_TAG_UE],
            due[COUNT_DATA_CE],
            due[COUNT_DATA_UE],
            due[COUNT_FILL],
            due[COUNT_WB]
            ));
  endtask

  // Counters, causes and the lost count after a flood. An event that a slice drops reaches
  // ERR_LOG_LOST only, so each counter may fall short of its events, and the shortfall over
  // all counters is the number of dropped events.
  task automatic flood_check(int round, longint baseline[6], longint due[6], longint lost_due,
                             err_log_t log);
    longint counted[6];
    longint total;
    longint sum;
    logic [31:0] status;
    logic [31:0] enable;
    total = 0;
    sum = 0;
    for (int kind = 0; kind < 6; kind++) begin
      slc_err_count(kind, counted[kind]);
      counted[kind] -= baseline[kind];
      total += due[kind];
      sum += counted[kind];
      if (counted[kind] > due[kind] || counted[kind] < 0)
        tb_error($sformatf(
                 "flood %0d: ERR_COUNT%0d grew by %0d for %0d events",
                 round,
                 kind,
                 counted[kind],
                 due[kind]
                 ));
    end
    tb_note($sformatf(
            "flood %0d: %0d events, %0d counted, %0d dropped", round, total, sum, total - sum));
    if (sum == total) tb_error($sformatf("flood %0d: no error event was dropped", round));
    if (!log.overflow || log.lost != lost_due)
      tb_error($sformatf(
               "flood %0d: log overflow %0d lost %0d, expected 1 and %0d",
               round,
               log.overflow,
               log.lost,
               lost_due
               ));
    slc_irq_status(status);
    for (int kind = 0; kind < 6; kind++) begin
      if (status[kind] != (counted[kind] > 0))
        tb_error($sformatf(
                 "flood %0d: IRQ_STATUS bit %0d is %0d with %0d events of its kind counted",
                 round,
                 kind,
                 status[kind],
                 counted[kind]
                 ));
    end
    apb_read(REG_IRQ_ENABLE, enable);
    if (irq != ((status & enable & 32'hFF) != 0))
      tb_error($sformatf(
               "flood %0d: irq_o %0d with IRQ_STATUS %02h and IRQ_ENABLE %02h",
               round,
               irq,
               status[7:0],
               enable[7:0]
               ));
    apb_read(REG_STATUS, status);
    if (!status[2]) tb_error($sformatf("flood %0d: STATUS.INEXACT clear after tag UEs", round));
  endtask

  task automatic test_error_flood();
    err_rec_t expected[$];
    err_rec_t leader;
    longint baseline[6];
    longint due[6];
    longint total;
    err_log_t log;
    la_t lines[$];
    bit found;
    int slice;
    wait_init();
    slice = NSLICES - 1;
    slc_part_set(1, 16'h0001);
    slc_commit();

    // Into an empty log, which keeps one of the flood's errors
    slc_err_log(log);
    if (log.valid || log.overflow || log.lost != 0) tb_error("error log not empty after reset");
    for (int kind = 0; kind < 6; kind++) slc_err_count(kind, baseline[kind]);
    flood_run(0, slice, due, expected);
    slc_err_log(log);
    found = 0;
    foreach (expected[i]) if (flood_log_matches(log, expected[i])) found = 1;
    if (!found)
      tb_error($sformatf(
               "flood 0: log holds kind %0d slice %0d set %0d way %0d line %09h, none of the planted errors",
               log.kind,
               log.slice,
               log.set,
               log.way,
               log.line
               ));
    total = 0;
    foreach (due[kind]) total += due[kind];
    flood_check(0, baseline, due, total - 1, log);

    // A logged error ahead of the second flood stays in the log
    slc_irq_clear(32'hFF);
    slc_err_clear();
    set_latency(20, 40);
    set_lines(slice, 500, 1, 11, lines);
    run_txn(line_write(0, 1, lines[0], 0));
    wait_quiet();
    plant_data_error(lines[0], 1, 2);
    leader = '{kind: 4, slice: slice, set: 500, way: model_way(lines[0]), line: lines[0]};
    run_txn(line_read(1 % NPORTS, 2, lines[0], 0));
    wait_quiet();
    wait_cycles(10);
    slc_err_log(log);
    if (!flood_log_matches(log, leader) || log.overflow || log.lost != 0)
      tb_error($sformatf(
               "leader: log valid %0d kind %0d set %0d way %0d line %09h overflow %0d lost %0d",
               log.valid,
               log.kind,
               log.set,
               log.way,
               log.line,
               log.overflow,
               log.lost
               ));
    slc_irq_clear(32'hFF);
    for (int kind = 0; kind < 6; kind++) slc_err_count(kind, baseline[kind]);
    flood_run(1, slice, due, expected);
    slc_err_log(log);
    if (!flood_log_matches(log, leader)) tb_error("flood 1 replaced the logged error");
    total = 0;
    foreach (due[kind]) total += due[kind];
    flood_check(1, baseline, due, total, log);

    slc_irq_clear(32'hFF);
    slc_err_clear();
    slc_err_log(log);
    if (log.valid || log.overflow || log.lost != 0)
      tb_error("error log not cleared by writing VALID");
    stress_knobs_off();
    check_counters();
  endtask

  // EXCLUSIVE MONITOR
  // Exclusive reads of the 8 B word at offset 0 by pairs of port and ID
  task automatic excl_read(int pair, la_t line);
    run_txn(make_read(pair % NPORTS, 8 + pair / NPORTS, {line, 6'd0}, 0, 3, 1, 0, 0, 1));
  endtask

  task automatic excl_write(int pair, la_t line, bit succeed, string what);
    axi_txn t;
    t = make_write(pair % NPORTS, 8 + pair / NPORTS, {line, 6'd0}, 0, 3, 1, 0, 0, 1);
    run_txn(t);
    if (t.bresp != (succeed ? 1 : 0))
      tb_error($sformatf("%s: exclusive write of pair %0d answered %0d", what, pair, t.bresp));
  endtask

  task automatic excl_random_port(int port, int count, la_t lines[$]);
    axi_txn open_list[$];
    for (int n = 0; n < count; n++) begin
      int id;
      int offset;
      la_t line;
      axi_txn t;
      id = 8 + urange(0, 5);
      line = lines[urange(0, lines.size() - 1)];
      offset = 8 * urange(0, 7);
      if (chance(15)) begin
        t = partial_write(port, 2, line, offset, 8, 0);
        submit(t);
        open_list.push_back(t);
        continue;
      end
      run_txn(make_read(port, id, {line, 6'(offset)}, 0, 3, 1, 0, 0, 1));
      wait_cycles(urange(0, 30));
      t = make_write(port, id, {line, 6'(offset)}, 0, 3, 1, 0, 0, 1);
      submit(t);
      open_list.push_back(t);
    end
    wait_all(open_list);
  endtask

  task automatic test_stress_excl();
    la_t lines[$];
    la_t shared[$];
    int slice;
    wait_init();
    cover_start();
    slice = 1 % NSLICES;
    set_lines(slice, 250, 12, 3, lines);

    // Twelve reservations into eight entries: the four oldest are gone
    for (int pair = 0; pair < 12; pair++) excl_read(pair, lines[pair]);
    for (int pair = 0; pair < 12; pair++)
      excl_write(pair, lines[pair], pair >= 12 - NRESV, "twelve reservations");

    // A repeated read makes its entry the youngest
    for (int pair = 0; pair < NRESV; pair++) excl_read(pair, lines[pair]);
    excl_read(0, lines[0]);
    excl_read(NRESV, lines[NRESV]);
    excl_write(1, lines[1], 0, "oldest entry after a refresh");
    for (int pair = 0; pair <= NRESV; pair++)
      if (pair != 1) excl_write(pair, lines[pair], 1, "refreshed table");

    // One entry per port and ID, the second line replaces the first
    excl_read(0, lines[9]);
    excl_read(0, lines[10]);
    excl_write(0, lines[9], 0, "replaced reservation");
    excl_write(0, lines[10], 1, "replacing reservation");

    // Every port on a few lines with plain writes between
    for (int i = 0; i < 4; i++) shared.push_back(lines[i]);
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            excl_random_port(p, 100, shared);
            workers--;
          end
        join_none
      end
    join
    wait_workers();
    wait_quiet();
    check_counters();
    cover_need(OUT_EXCL_FAIL, "exclusive write without a reservation");
  endtask

  // RANDOM MIX
  task automatic mask_churn();
    workers++;
    fork
      begin
        int step;
        step = 0;
        while (!stress_stop) begin
          wait_cycles(urange(300, 900));
          slc_part_set(1, (step % 2) ? 16'h0003 : 16'h000F);
          slc_commit();
          step++;
        end
        workers--;
      end
    join_none
  endtask

  task automatic test_stress_mix();
    la_t cpu_pool[$];
    la_t io_pool[$];
    int count;
    wait_init();
    cover_start();
    clear_peaks();
    count = knob("bursts", (NPORTS == 4) ? 1000 : 1500);
    for (int slice = 0; slice < NSLICES; slice++) begin
      set_lines(slice, 40, 24, 3, cpu_pool);
      set_lines(slice, 41, 8, 3, cpu_pool);
    end
    for (int i = 0; i < 48; i++) io_pool.push_back(cpu_pool[urange(0, cpu_pool.size()-1)]);
    for (int i = 0; i < 8; i++) poison_memory(cpu_pool[urange(0, cpu_pool.size()-1)], urange(0, 7));
    slc_part_set(1, 16'h000F);
    slc_part_set(2, 16'h00F0);
    slc_part_set(3, 16'hFF00);
    slc_part_set(4, 16'h0000);
    slc_commit();

    set_backpressure(25);
    set_latency(10, 400);
    ready_hold_pct = 3;
    ready_hold_max = 40;
    w_hold_pct = 5;
    w_hold_max = 12;
    mem_rd_err_pct = 1;
    mem_wr_err_pct = 1;
    stress_stop = 0;
    hold_b_waves(700, 120);
    mask_churn();
    fork
      cpu_traffic(0, count, cpu_pool, 1, 12, 2);
      cpu_traffic(NPORTS - 1, count / 2, cpu_pool, 4, 6);
      if (NPORTS == 4) cpu_traffic(1, count, cpu_pool, 0, 12);
      gpu_traffic((NPORTS == 4) ? 2 : 1, count / 4, cpu_pool[0] & ~34'hFFF, 16, 2);
      io_traffic(NPORTS - 1, count / 2, io_pool, 3);
      failed_fills(count / 100, cpu_pool, 400);
    join
    stress_stop = 1;
    wait_workers();
    stress_knobs_off();
    wait_quiet();

    slc_flush(WAY, CLEAN, 0, '0, '0, 16'hFFFF);
    slc_wait_idle();
    wait_quiet();
    foreach (cpu_pool[i]) begin
      string why;
      if (!memory_holds_image(cpu_pool[i], why))
        tb_error($sformatf("memory does not hold line %09h after the flush: %s", cpu_pool[i], why));
    end
    check_counters();
    tb_note($sformatf(
            "peaks in slice 0: %0d MSHRs, %0d write-back entries, %0d parked",
            mshr_peak[0],
            wb_peak[0],
            parked_peak[0]
            ));
    cover_need(OUT_RD_MERGE, "read joined an open fetch");
    cover_need(OUT_WR_MERGE, "write merged");
    cover_need(OUT_RD_FORWARD, "forward from a write-back");
    cover_need(OUT_PARK, "park");
    cover_need(OUT_WR_AROUND, "write-around");
    cover_need(OUT_EXCL_FAIL, "exclusive failure");
    cover_need(OUT_INSTALL_DROP, "failed fill dropped");
  endtask

  // LONG WAITS
  // Misses at memory rate and hit reads into one slice, and dirty victims read back through
  // forwards and written right behind, with RREADY stalled in long runs and fast write
  // responses. Forwards then hold their write-back entries past B, the data queue holds T4,
  // and walk steps wait at T0 while WALK_CFG changes under them.
  task automatic long_wait_port(int port, int count, la_t pool[$], la_t resident[$], la_t fresh[$],
                                la_t others[$]);
    axi_txn open_list[$];
    for (int n = 0; n < count; n++) begin
      axi_txn t;
      la_t target;
      la_t victim;
      int kind;
      while (open_count(open_list) >= 16) @(posedge clk);
      kind = urange(0, 99);
      if (kind < 30) begin
        // Misses at memory rate, a quarter of them partial writes, fill the data queue
        target = absent_line(fresh);
        t = chance(25) ? partial_write(port, urange(0, 3), target, 8 * urange(0, 7), 8, 3) :
          line_read(port, urange(0, 3), target, 3);
        submit(t);
        open_list.push_back(t);
      end else if (kind < 55) begin
        t = line_read(port, urange(0, 3), resident[urange(0, resident.size()-1)], 2);
        submit(t);
        open_list.push_back(t);
      end else if (kind < 65) begin
        // Hits of other slices share the port's return path with the forwards
        t = line_read(port, urange(0, 3), others[urange(0, others.size()-1)], 2);
        submit(t);
        open_list.push_back(t);
      end else begin
        target = absent_line(pool);
        t = line_write(port, urange(0, 3), target, 1);
        submit(t);
        open_list.push_back(t);
        if (next_dirty_victim(target, 16'h0003, victim)) begin
          t = line_read((port + 1) % NPORTS, urange(4, 7), victim, 1);
          submit(t);
          open_list.push_back(t);
          if (chance(60)) begin
            wait_cycles(urange(0, 30));
            t = partial_write(port, urange(0, 3), victim, 8 * urange(0, 7), 8, 1);
            submit(t);
            open_list.push_back(t);
          end
        end
      end
    end
    wait_all(open_list);
  endtask

  task automatic walk_cfg_toggle();
    workers++;
    fork
      begin
        bit enable;
        enable = 0;
        while (!stress_stop) begin
          wait_cycles(urange(20, 80));
          enable = !enable;
          slc_walk_cfg(enable, 0);
        end
        slc_walk_cfg(0, 0);
        workers--;
      end
    join_none
  endtask

  // WALK STEPS HELD BY A HIT FLOOD
  // The walker of an idle slice runs ahead of its schedule, so a walk step that is not urgent
  // waits under a flood of read hits until the schedule catches up. Every way of the sets
  // it reaches holds a line, so the step scrubs under one WALK_CFG setting and not the other.
  localparam int LONG_WALK_SET = 240;
  localparam int LONG_WALK_SETS = 64;

  task automatic long_walk_fill(ref la_t lines[$]);
    axi_txn open_list[$];
    for (int tag = 0; tag < 16; tag++)
      for (int set = 0; set < LONG_WALK_SETS; set++)
        lines.push_back(make_line(0, LONG_WALK_SET + set, longint'(300 + tag)));
    foreach (lines[i]) begin
      axi_txn t;
      while (open_count(open_list) >= 32) @(posedge clk);
      t = line_write(i % NPORTS, i % 4, lines[i], 0);
      submit(t);
      open_list.push_back(t);
    end
    wait_all(open_list);
  endtask

  task automatic long_walk_flood(la_t lines[$], int length, int cfg_delay);
    longint start;
    longint passes_before;
    passes_before = offer_cycle[0].size();
    start = cycle;
    while (offer_cycle[0].size() == passes_before && cycle - start < 6000) @(posedge clk);
    while (walk_p[0] >= LONG_WALK_SET - 4 && cycle - start < 12000) @(posedge clk);
    while (walk_p[0] < LONG_WALK_SET - 4 && cycle - start < 12000) @(posedge clk);
    tb_note($sformatf("hit flood into slice 0 with its walker at set %0d", walk_p[0]));
    stress_stop = 0;
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            axi_txn open_list[$];
            int n;
            n = p * 7;
            while (!stress_stop) begin
              axi_txn t;
              if (open_count(open_list) >= 40 || ar_queue[p].size() >= 4) begin
                @(posedge clk);
                continue;
              end
              t = sized_read(p, n % 8, {lines[(n*NPORTS+p)%lines.size()], 6'd0}, BUS_BYTES, 0);
              n++;
              submit(t);
              open_list.push_back(t);
            end
            wait_all(open_list);
            workers--;
          end
        join_none
      end
      begin
        wait_cycles(cfg_delay);
        slc_walk_cfg(1, 0);
        wait_cycles(length - cfg_delay);
        stress_stop = 1;
      end
    join
    wait_workers();
    slc_walk_cfg(0, 0);
    wait_quiet();
  endtask

  // T4 HELD BY A STARVED HIT READ
  // MSHR target beats of port 0 take the spare entry of the port's response queue each time a
  // beat leaves it, so no credit goes back to the data unit while they last. A hit read of port
  // 0 then waits at the head of the data op queue, and the ops behind it hold T4. Writes to
  // lines whose write-backs wait for B look up in the held pipeline, and the B responses are
  // let go once the hold has begun, so the writes park long after them.
  localparam int LONG_HOLD_SET = 700;

  task automatic long_hold_setup(ref la_t hits[$]);
    for (int i = 0; i < 16; i++) hits.push_back(make_line(0, LONG_HOLD_SET + i, 400));
    foreach (hits[i]) run_txn(line_read(i % NPORTS, 0, hits[i], 0));
    slc_part_set(4, 16'h0001);
    slc_commit();
  endtask

  task automatic long_hold_round(int round, la_t hits[$], la_t others[$], int fetches, int targets,
                                 int reads, int delay, int contend);
    la_t held[$];
    axi_txn list[$];
    axi_txn hit_list[$];
    axi_txn fetch_list[$];
    longint start;
    longint fills_go;
    longint last_commit;
    longint first_hit;
    longint fetch_first;
    longint fetch_last;
    int committed;
    wait_quiet();

    // Dirty lines evicted into write-back entries whose B waits
    for (int i = 0; i < 8; i++)
      held.push_back(make_line(0, LONG_HOLD_SET + 64 + 8 * (round % 32) + i, 500));
    foreach (held[i]) begin
      axi_txn t;
      t = line_write(1 + i % (NPORTS - 1), 0, held[i], 4);
      submit(t);
      list.push_back(t);
    end
    wait_all(list);
    mem_hold_b = 1;
    foreach (held[i]) begin
      axi_txn t;
      t = line_write(1 + i % (NPORTS - 1), 1, make_line(0, set_of_line(held[i]), 501), 4);
      submit(t);
      list.push_back(t);
    end
    wait_all(list);

    // No-allocate fetches of port 0 with several targets each, fills held until all are due
    mem_hold_r = 1;
    for (int i = 0; i < fetches; i++) begin
      la_t line;
      line = make_line(0, LONG_HOLD_SET + 16 + i, 600 + round);
      for (int k = 0; k < targets; k++) begin
        axi_txn t;
        t = line_read(0, 4 + k, line, 0, 2);
        submit(t);
        list.push_back(t);
        fetch_list.push_back(t);
      end
    end
    start = cycle;
    foreach (list[i]) while (!list[i].ops[0].committed && cycle - start < 2000) @(posedge clk);
    wait_cycles(mem_lat_max + 10);

    // Fills go, then hit reads of port 0, writes to the held lines and reads of other slices
    // that share the port's return path
    mem_hold_r = 0;
    fills_go = cycle;
    stress_stop = 0;
    if (contend > 0) begin
      workers++;
      fork
        begin
          axi_txn open_list[$];
          int n;
          n = 0;
          while (!stress_stop) begin
            axi_txn t;
            if (open_count(open_list) >= contend) begin
              @(posedge clk);
              continue;
            end
            t = line_read(0, 8 + n % 4, others[n%others.size()], 0);
            n++;
            submit(t);
            open_list.push_back(t);
          end
          wait_all(open_list);
          workers--;
        end
      join_none
    end
    wait_cycles(delay);
    for (int i = 0; i < reads; i++) begin
      axi_txn t;
      t = line_read(0, i % 4, hits[(i+5*round)%hits.size()], 0);
      submit(t);
      hit_list.push_back(t);
      list.push_back(t);
      if (i < held.size()) begin
        t = line_write(1 + i % (NPORTS - 1), 2, held[i], 4);
        submit(t);
        list.push_back(t);
      end
    end

    // B responses go once the hit reads have stopped committing
    start = cycle;
    last_commit = cycle;
    committed = 0;
    while (cycle - start < 400) begin
      int now;
      now = 0;
      foreach (hit_list[i]) if (hit_list[i].ops[0].committed) now++;
      if (now != committed) begin
        committed = now;
        last_commit = cycle;
      end
      if (committed >= 2 && committed < hit_list.size() && cycle - last_commit >= 6) break;
      if (committed == hit_list.size()) break;
      @(posedge clk);
    end
    mem_hold_b = 0;
    tb_note($sformatf(
            "hold round %0d: B responses go %0d cycles after the fills, %0d of %0d hit reads committed",
            round,
            cycle - fills_go,
            committed,
            hit_list.size()
            ));
    wait_all(list);
    stress_stop = 1;
    wait_workers();

    // Timeline from the fill release
    first_hit = -1;
    last_commit = -1;
    foreach (hit_list[i]) begin
      if (first_hit < 0 || hit_list[i].ops[0].commit_cycle < first_hit)
        first_hit = hit_list[i].ops[0].commit_cycle;
      if (hit_list[i].ops[0].commit_cycle > last_commit)
        last_commit = hit_list[i].ops[0].commit_cycle;
    end
    fetch_first = -1;
    fetch_last = -1;
    foreach (fetch_list[i]) begin
      if (fetch_first < 0 || fetch_list[i].t_first < fetch_first)
        fetch_first = fetch_list[i].t_first;
      if (fetch_list[i].t_done > fetch_last) fetch_last = fetch_list[i].t_done;
    end
    tb_note($sformatf(
            "hold round %0d: hit reads commit from %0d to %0d, fetched targets return from %0d to %0d",
            round,
            first_hit - fills_go,
            last_commit - fills_go,
            fetch_first - fills_go,
            fetch_last - fills_go
            ));
  endtask

  task automatic test_stress_long_waits();
    la_t pool[$];
    la_t resident[$];
    la_t fresh[$];
    la_t others[$];
    la_t walk_lines[$];
    la_t hold_hits[$];
    int count;
    longint walk_wait;
    longint t3_wait;
    wait_init();
    cover_start();
    clear_peaks();
    for (int slice = 0; slice < NSLICES; slice++) begin
      tb_walk_pkg::walk_wait_longest[slice] = 0;
      t3_commit_longest[slice] = 0;
    end
    wb_park_after_b_longest = 0;
    wb_release_longest = 0;
    walk_cfg_straddles = 0;
    walk_cfg_straddle_longest = 0;
    count = knob("bursts", 300);
    slc_part_set(1, 16'h0003);
    slc_part_set(2, 16'hFF00);
    slc_part_set(3, 16'h00F0);
    slc_commit();
    for (int set = 0; set < 8; set++) set_lines(0, 120 + set, 12, 50, pool);
    for (int set = 0; set < 4; set++) set_lines(0, 140 + set, 8, 70, resident);
    for (int set = 0; set < 16; set++) set_lines(0, 200 + set, 16, 90, fresh);
    for (int slice = 1; slice < NSLICES; slice++) set_lines(slice, 140, 8, 70, others);
    foreach (resident[i]) run_txn(line_read(i % NPORTS, 0, resident[i], 2));
    foreach (others[i]) run_txn(line_read(i % NPORTS, 0, others[i], 2));
    wait_quiet();

    set_latency(60, 80);
    mem_b_lat_min = 4;
    mem_b_lat_max = 16;
    ready_hold_pct = 2;
    ready_hold_max = 400;
    stress_stop = 0;
    walk_cfg_toggle();
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            long_wait_port(p, count, pool, resident, fresh, others);
            workers--;
          end
        join_none
      end
    join
    while (workers > 1) @(posedge clk);
    stress_stop = 1;
    wait_workers();
    stress_knobs_off();
    mem_b_lat_min = -1;
    mem_b_lat_max = -1;
    wait_quiet();

    // Directed phases
    long_walk_fill(walk_lines);
    for (int round = 0; round < knob("walk_rounds", 1); round++)
      long_walk_flood(walk_lines, knob("flood_cycles", 900), knob("cfg_delay", 100));
    long_hold_setup(hold_hits);
    // The hold depends on when the hit reads meet the target beats, so the rounds sweep the
    // delay from the fill release to the hit reads and the reads that share the port
    for (int round = 0; round < knob("hold_rounds", 48); round++) begin
      long_hold_round(round, hold_hits, others, (round < 24) ? 16 : 14, 2, 8, knob("hold_delay", 16
                      ) + 2 * (round % 24), (round < 24) ? 8 : 12);
    end
    wait_quiet();
    check_counters();

    // Reach
    walk_wait = 0;
    t3_wait = 0;
    for (int slice = 0; slice < NSLICES; slice++) begin
      if (tb_walk_pkg::walk_wait_longest[slice] > walk_wait)
        walk_wait = tb_walk_pkg::walk_wait_longest[slice];
      if (t3_commit_longest[slice] > t3_wait) t3_wait = t3_commit_longest[slice];
    end
    tb_note($sformatf(
            "longest walk step wait at T0 %0d cycles, longest T3 read to commit %0d cycles",
            walk_wait,
            t3_wait
            ));
    tb_note($sformatf(
            "%0d walk steps on the channel across a WALK_CFG change, the latest committed %0d cycles after the write",
            walk_cfg_straddles,
            walk_cfg_straddle_longest
            ));
    tb_note($sformatf(
            "write-back entries: park on the line up to %0d cycles after B, release allowed up to %0d, next op on the line %0d cycles after B at the earliest",
            wb_park_after_b_longest,
            wb_release_longest,
            wb_reuse_after_b_shortest
            ));
    figure("long_waits_walk_wait", $sformatf("%0d", walk_wait), "cycles", "none");
    figure("long_waits_t3_commit", $sformatf("%0d", t3_wait), "cycles", "none");
    figure("long_waits_park_after_b", $sformatf("%0d", wb_park_after_b_longest), "cycles", "none");
    if (walk_wait <= 100)
      tb_error($sformatf(
               "no walk step waited more than 100 cycles at T0, the longest %0d", walk_wait));
    if (walk_cfg_straddle_longest <= 64) begin
      tb_error($sformatf(
               "no walk step offered across a WALK_CFG change committed more than 64 cycles after it, the latest %0d",
               walk_cfg_straddle_longest
               ));
    end
    if (wb_park_after_b_longest <= 64) begin
      tb_error($sformatf(
               "no op parked on a write-back entry more than 64 cycles after its B, the longest %0d",
               wb_park_after_b_longest
               ));
    end
    if (t3_wait <= 64)
      tb_error(
        $sformatf(
        "no op stayed more than 64 cycles from its T3 read to its commit, the longest %0d", t3_wait
        ));
    cover_need(OUT_RD_FORWARD, "read forwarded from a pending write-back");
    cover_need(OUT_PARK, "op parked on a pending write-back");
  endtask

  `TB_TEST(stress_mshr)
  `TB_TEST(stress_replay)
  `TB_TEST(stress_resp)
  `TB_TEST(stress_wb)
  `TB_TEST(stress_wdata)
  `TB_TEST(stress_errq)
  `TB_TEST(stress_excl)
  `TB_TEST(stress_mix)
  `TB_TEST(error_flood)
  `TB_TEST(stress_long_waits)
