  // BOUNDARY TESTS
  localparam string BOUNDARY_TEST_NAMES = "hit_adjacent rready_stall flush_idle_window";

  // Back-to-back ops on one set issue five cycles apart, so a read that issues
  // in the first cycle the same-set hold allows commits five cycles after the
  // op ahead of it on that set. A new request is not held behind a walk step,
  // so that pair is left out of the spacing check.
  localparam int SET_SPACING = 5;
  localparam int GAP_BINS = 16;

  // COMMITS ON ONE SET
  // Distances are taken from the commit monitor's own cycle stamps.
  bit adjacent_watch;
  longint set_last_cycle[longint];
  outcome_e set_last_outcome[longint];
  la_t set_last_line[longint];
  longint install_gaps[GAP_BINS];  // read hits by distance from the install of their line
  longint write_gaps[GAP_BINS];    // read hits by distance from a write hit of their line
  longint install_seen[la_t];      // bench cycle in which the install record was seen
  longint closest_on_set = 1 << 30;

  always @(posedge clk) begin
    if (rst_n && adjacent_watch) begin
      for (int slice = 0; slice < NSLICES; slice++) begin
        trace_t t;
        longint key;
        t = trace[slice];
        if (!t.valid || t.op == OP_INIT) continue;
        key = longint'(slice) * NSETS + longint'(t.set);
        if (set_last_cycle.exists(key)) begin
          longint gap;
          int bin;
          gap = longint'(t.cycle) - set_last_cycle[key];
          bin = (gap >= GAP_BINS) ? GAP_BINS - 1 : int'(gap);
          if (gap < closest_on_set &&
              !(set_last_outcome[key] == OUT_WALK && t.op inside {OP_READ, OP_WRITE}))
            closest_on_set = gap;
          if (t.op == OP_READ && t.outcome == OUT_RD_HIT && set_last_line[key] == t.line) begin
            if (set_last_outcome[key] == OUT_INSTALL) install_gaps[bin]++;
            if (set_last_outcome[key] == OUT_WR_HIT) write_gaps[bin]++;
          end
        end
        set_last_cycle[key] = longint'(t.cycle);
        set_last_outcome[key] = t.outcome;
        set_last_line[key] = t.line;
        if (t.op == OP_INSTALL) install_seen[t.line] = cycle;
      end
    end
  end

  function automatic string gap_text(longint gaps[GAP_BINS]);
    string text;
    text = "";
    for (int d = 1; d < GAP_BINS; d++) text = {text, $sformatf(" %0d", gaps[d])};
    return text;
  endfunction

  // READ HIT RIGHT BEHIND AN INSTALL OR A WRITE HIT
  bit adjacent_stop;

  // Hits on other sets of the slice keep its data queue busy, so that some
  // installs and reads of the sweep find the data path loaded
  task automatic adjacent_background(int port, la_t lines[$]);
    workers++;
    fork
      begin
        axi_txn open_list[$];
        int n;
        n = 0;
        while (!adjacent_stop) begin
          axi_txn t;
          if (open_count(open_list) >= 6) begin
            @(posedge clk);
            continue;
          end
          t = line_read(port, 50 + n % 4, lines[n%lines.size()], 0);
          submit(t);
          open_list.push_back(t);
          n++;
          wait_cycles(urange(0, 2));
        end
        wait_all(open_list);
        workers--;
      end
    join_none
  endtask

  // One 32 B beat of a line: a full beat, sparse strobes in the beat, or the whole line
  function automatic axi_txn beat_write(int port, int id, la_t line, int beat, int kind);
    if (kind == 2) return line_write(port, id, line, 0);
    return make_write(
      port, id, {line, 6'(32 * beat)}, 32 / BUS_BYTES - 1, BUS_SIZE, 1, 0, 0, 0, kind == 1
    );
  endfunction

  // A read of that beat: the beat alone, the line with the beat critical, or 8 B inside it
  function automatic axi_txn beat_read(int port, int id, la_t line, int beat, int kind);
    case (kind)
      0: return make_read(port, id, {line, 6'(32 * beat)}, 32 / BUS_BYTES - 1, BUS_SIZE, 1, 0, 0);
      1: return make_read(port, id, {line, 6'(32 * beat)}, MEM_BEATS - 1, BUS_SIZE, 2, 0, 0);
      default: return make_read(port, id, {line, 6'(32 * beat + 8 * urange(0, 3))}, 0, 3, 1, 0, 0);
    endcase
  endfunction

  // Miss on a fresh line, then a second read of it `delay` cycles after the
  // miss's AR handshake; a negative delay sends no second read
  task automatic install_trial(la_t line, int miss_port, int read_port, int delay,
                               ref axi_txn list[$]);
    axi_txn miss;
    miss = line_read(miss_port, 2, line, 0);
    submit(miss);
    list.push_back(miss);
    while (miss.t_addr < 0) @(posedge clk);
    if (delay >= 0) begin
      wait_cycles(delay);
      list.push_back(alternate_read(read_port, 3, line));
      submit(list[$]);
    end
    wait_all(list);
    while (mshr_open.exists(line)) @(posedge clk);
    wait_cycles(12);
  endtask

  task automatic test_hit_adjacent();
    axi_txn all[$];
    la_t busy_lines[$];
    la_t dirty_lines[$];
    int rounds;
    int background_port;
    int tag;
    watchdog_limit = cycle + 300000;
    rounds = knob("rounds", 4);
    wait_init();
    set_latency(30, 30);
    background_port = NPORTS - 1;
    adjacent_watch = 1;

    // Resident lines for the background hits and the write sweep
    for (int slice = 0; slice < NSLICES; slice++) begin
      for (int i = 0; i < 8; i++) busy_lines.push_back(make_line(slice, 900 + 4 * i + i % 4, 7));
      for (int i = 0; i < 4; i++) dirty_lines.push_back(make_line(slice, 800 + i, 7));
    end
    foreach (busy_lines[i]) submit(line_read(i % NPORTS, 0, busy_lines[i], 0));
    foreach (dirty_lines[i]) submit(line_write(i % NPORTS, 1, dirty_lines[i], 0));
    wait_quiet();

    // Installs. The first trial of a round has no second read and gives the
    // install's distance from the AR handshake, and the sweep then places the
    // second read around it.
    tag = 300;
    for (int round = 0; round < rounds; round++) begin
      int slice;
      int set;
      longint offset;
      axi_txn probe[$];
      la_t line;
      bit loaded;
      slice = (round * 3) % NSLICES;
      loaded = round % 2 == 1;
      set = 100 + 64 * round;
      line = make_line(slice, set, tag++);
      install_trial(line, 0, 1, -1, probe);
      offset = install_seen[line] - probe[0].t_addr;
      foreach (probe[i]) all.push_back(probe[i]);
      if (loaded) begin
        la_t own[$];
        foreach (busy_lines[i]) if (slice_of(busy_lines[i]) == slice) own.push_back(busy_lines[i]);
        adjacent_stop = 0;
        adjacent_background(background_port, own);
      end
      for (int delay = int'(offset) - 24; delay <= int'(offset) + 6; delay++) begin
        axi_txn list[$];
        line = make_line(slice, ++set, tag);
        install_trial(line, 0, 1, (delay < 0) ? 0 : delay, list);
        foreach (list[i]) all.push_back(list[i]);
      end
      if (loaded) begin
        adjacent_stop = 1;
        wait_workers();
      end
      tb_note($sformatf(
              "install round %0d in slice %0d%s: install %0d cycles after the miss's AR",
              round,
              slice,
              loaded ? " under hits" : "",
              offset
              ));
    end

    // Write hits. The line is dirty already, so the write needs no set write
    // and the read can issue in the first cycle after the write's commit.
    for (int round = 0; round < rounds; round++) begin
      bit loaded;
      int slice;
      loaded = round % 2 == 1;
      slice = (round * 5 + 1) % NSLICES;
      if (loaded) begin
        la_t own[$];
        foreach (busy_lines[i]) if (slice_of(busy_lines[i]) == slice) own.push_back(busy_lines[i]);
        adjacent_stop = 0;
        adjacent_background(background_port, own);
      end
      for (int delay = -4; delay <= 28; delay++) begin
        axi_txn write;
        axi_txn read;
        la_t line;
        int beat;
        line = dirty_lines[4 * slice + (delay + 4) % 4];
        beat = urange(0, 1);
        write = beat_write(0, 4 + urange(0, 3), line, beat, urange(0, 2));
        read = beat_read(1, urange(0, 3), line, beat, urange(0, 2));
        if (delay >= 0) begin
          submit(write);
          wait_cycles(delay);
          submit(read);
        end else begin
          submit(read);
          wait_cycles(-delay);
          submit(write);
        end
        wait_txn(write);
        wait_txn(read);
        all.push_back(write);
        all.push_back(read);
        wait_cycles(12);
      end
      if (loaded) begin
        adjacent_stop = 1;
        wait_workers();
      end
    end
    wait_quiet();
    adjacent_watch = 0;

    tb_note($sformatf(
            "read hits 1 to %0d cycles after the install of their line:%s",
            GAP_BINS - 1,
            gap_text(
              install_gaps
            )
            ));
    tb_note($sformatf(
            "read hits 1 to %0d cycles after a write hit of their line:%s",
            GAP_BINS - 1,
            gap_text(
              write_gaps
            )
            ));
    tb_note($sformatf(
            "read hit issued right behind an install %0d times, right behind a write hit %0d times",
            install_gaps[SET_SPACING],
            write_gaps[SET_SPACING]
            ));
    if (closest_on_set < SET_SPACING)
      tb_error($sformatf(
               "two commits on one set %0d cycles apart, the same-set hold allows %0d",
               closest_on_set,
               SET_SPACING
               ));
    if (install_gaps[SET_SPACING] == 0)
      tb_error($sformatf(
               "cover point not reached: no read hit committed %0d cycles after the install of its line",
               SET_SPACING
               ));
    if (write_gaps[SET_SPACING] == 0)
      tb_error($sformatf(
               "cover point not reached: no read hit committed %0d cycles after a write hit of its line",
               SET_SPACING
               ));
    set_latency(20, 40);
    check_counters();
  endtask

  // ONE PORT'S RREADY HELD, THEN SLOW
  // The requester's RREADY is forced, because a hierarchical write into its
  // stall counter is lost in our simulator (Verilator 5.052). A release shows
  // at the second rising edge after it, because the forced value stays until
  // the requester assigns RREADY again.
  int rready_pace[NPORTS];  // 0 leaves RREADY to the requester, 1 holds it low, n > 1 raises it one cycle in n
  bit rready_forced[NPORTS];

  for (genvar gp = 0; gp < NPORTS; gp++) begin : gen_rready_pace
    always @(negedge clk) begin
      if (rready_pace[gp] == 1 || (rready_pace[gp] > 1 && cycle % rready_pace[gp] > 1)) begin
        force gen_port[gp].u_requester.rready = 1'b0;
        rready_forced[gp] = 1;
      end else if (rready_forced[gp]) begin
        release gen_port[gp].u_requester.rready;
        rready_forced[gp] = 0;
      end
    end
  end

  bit stall_stream_stop;
  bit stall_feed_stop;
  axi_txn stall_reads[$];

  task automatic stall_stream(int port);
    workers++;
    fork
      begin
        axi_txn open_list[$];
        int n;
        n = 0;
        while (!stall_stream_stop) begin
          axi_txn t;
          if (open_count(open_list) >= 32 || ar_queue[port].size() >= 4) begin
            @(posedge clk);
            continue;
          end
          t = sized_read(port, n % 8, stream_addr(1, port, n, 64, 0), 64, 0);
          n++;
          submit(t);
          open_list.push_back(t);
        end
        wait_all(open_list);
        workers--;
      end
    join_none
  endtask

  // Reads of the stalled port: hits of one and two beats, 8 B reads, 256 B
  // reads over four lines and no-allocate misses, all in partition 1
  function automatic axi_txn stalled_read(int n, la_t first, int count);
    la_t line;
    line = first + la_t'(urange(0, count - 1));
    case (n % 6)
      0, 1: return line_read(0, n % 8, line, 1);
      2: return make_read(0, n % 8, {line, 6'd32}, 32 / BUS_BYTES - 1, BUS_SIZE, 1, 1, 0);
      3: return make_read(0, n % 8, {first + la_t'(4 * urange(0, count / 4 - 1)), 6'd0},
                          256 / BUS_BYTES - 1, BUS_SIZE, 1, 1, 0);
      4: return line_read(0, n % 8, la_t'(34'h60000) + la_t'(n), 1, 2);
      default: return make_read(0, n % 8, {line, 6'(8 * urange(0, 7))}, 0, 3, 1, 1, 0);
    endcase
  endfunction

  task automatic stall_feed(la_t first, int count, int queued);
    int n;
    n = stall_reads.size();
    while (!stall_feed_stop) begin
      if (ar_queue[0].size() < queued) begin
        stall_reads.push_back(stalled_read(n++, first, count));
        submit(stall_reads[$]);
      end
      @(posedge clk);
    end
  endtask

  function automatic real others_bandwidth(longint start_beats[NPORTS], int window);
    real total;
    total = 0;
    for (int port = 1; port < NPORTS; port++)
    total += real'(req_r_beats[port] - start_beats[port]) * BUS_BYTES / window;
    return total;
  endfunction

  task automatic measure_others(int window, output real bandwidth);
    longint start_beats[NPORTS];
    for (int port = 0; port < NPORTS; port++) start_beats[port] = req_r_beats[port];
    wait_cycles(window);
    bandwidth = others_bandwidth(start_beats, window);
  endtask

  task automatic test_rready_stall();
    la_t first;
    int count;
    int window;
    longint misses_before;
    longint stalled_beats;
    longint held_beats;
    longint released;
    real baseline;
    real held;
    real slow;
    int lost;
    int slow_pace;
    watchdog_limit = cycle + 200000;
    window = knob("window", 3000);
    slow_pace = knob("slow_pace", 8);
    wait_init();

    // Resident lines: 256 per streaming port and 128 for the stalled port
    first = la_t'(34'h50000);
    count = 128;
    for (int line = 0; line < 256; line++) begin
      for (int port = 1; port < NPORTS; port++) begin
        while (ar_queue[port].size() >= 8) @(posedge clk);
        submit(line_read(port, line % 8, la_t'(sweep_base(port) >> 6) + la_t'(line), 0));
      end
      if (line < count) begin
        while (ar_queue[0].size() >= 8) @(posedge clk);
        submit(line_read(0, line % 8, first + la_t'(line), 1));
      end
    end
    wait_quiet();
    misses_before = misses[0];

    // Other ports stream while the stalled port is idle
    stall_stream_stop = 0;
    for (int port = 1; port < NPORTS; port++) stall_stream(port);
    wait_cycles(300);
    measure_others(window, baseline);

    // RREADY low with every read slot of the port taken
    rready_pace[0] = 1;
    for (int n = 0; n < 96; n++) begin
      stall_reads.push_back(stalled_read(n, first, count));
      submit(stall_reads[$]);
    end
    wait_cycles(300);
    held_beats = req_r_beats[0];
    measure_others(window, held);
    if (req_r_beats[0] != held_beats)
      tb_error($sformatf("port 0 took %0d R beats with RREADY low", req_r_beats[0] - held_beats));

    // RREADY high one cycle in slow_pace, with reads kept queued at the port
    rready_pace[0] = slow_pace;
    stall_feed_stop = 0;
    fork
      stall_feed(first, count, 16);
    join_none
    wait_cycles(300);
    measure_others(window, slow);
    stall_feed_stop = 1;
    @(posedge clk);

    // Release, then every beat of the stalled port must arrive
    rready_pace[0] = 0;
    stall_stream_stop = 1;
    released = cycle;
    foreach (stall_reads[i])
      while (!stall_reads[i].done && cycle < released + 20000) @(posedge clk);
    lost = 0;
    stalled_beats = 0;
    foreach (stall_reads[i]) begin
      axi_txn t;
      t = stall_reads[i];
      stalled_beats += t.rdata.size();
      if (t.done && t.rdata.size() == t.beats()) continue;
      lost++;
      if (lost <= 4)
        tb_error($sformatf(
                 "port 0 id %0d read of %010h has %0d of %0d beats %0d cycles after RREADY was released",
                 t.id,
                 t.addr,
                 t.rdata.size(),
                 t.beats(),
                 cycle - released
                 ));
    end
    if (lost > 4) tb_error($sformatf("port 0 has %0d reads with beats missing", lost));
    wait_workers();
    wait_quiet();

    tb_note($sformatf(
            "port 0 sent %0d reads and took %0d R beats; ports 1 to %0d read %.1f B/cycle alone, %.1f with port 0 held, %.1f with port 0 ready one cycle in %0d",
            stall_reads.size(),
            stalled_beats,
            NPORTS - 1,
            baseline,
            held,
            slow,
            slow_pace
            ));
    figure("rready_stall_others_read_hit_bw_alone", $sformatf("%.1f", baseline), "B/cycle", "none");
    figure("rready_stall_others_read_hit_bw_held", $sformatf("%.1f", held), "B/cycle", "none");
    figure("rready_stall_others_read_hit_bw_slow", $sformatf("%.1f", slow), "B/cycle", "none");
    if (misses[0] != misses_before)
      tb_error($sformatf("%0d read misses in the resident streams", misses[0] - misses_before));
    check_counters();
  endtask

  // WAIT FOR IDLE RIGHT AFTER A FLUSH COMMAND
  // A transfer started with apb_next has its setup phase in the cycle right
  // after the access phase of the one before it. Only the last transfer of a
  // run lowers psel, so that psel is assigned once per edge. Lowering it after
  // every transfer left it low in the next setup phase in this bench.
  task automatic apb_next(bit write, logic [11:0] addr, logic [31:0] wdata, bit last,
                          output logic [31:0] rdata);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    if (pslverr) tb_error($sformatf("APB access to %03h answered PSLVERR", addr));
    if (last) begin
      psel <= 0;
      penable <= 0;
    end
  endtask

  function automatic logic [31:0] flush_word(int sel, flush_kind_e op);
    return {26'b0, 2'(sel), 2'b00, 2'(op)};
  endfunction

  typedef enum int {
    FOLLOW_NONE,     // slc_wait_idle is the next access
    FOLLOW_POLL,     // back-to-back reads of FLUSH_STATUS and STATUS
    FOLLOW_COMMAND,  // a second command
    FOLLOW_CHAIN     // a CLEAN first, and the flush right after its BUSY clears
  } follow_e;

  task automatic flush_round(int round, int part, flush_kind_e op, follow_e follow, int gap,
                             logic [31:0] second);
    logic [31:0] value;
    bit alone;
    alone = follow == FOLLOW_NONE || follow == FOLLOW_CHAIN || gap > 0;

    // The CLEAN of a chained round must be done before its flush is written
    @(posedge clk);
    if (follow == FOLLOW_CHAIN) begin
      int polls;
      apb_next(1, REG_FLUSH_CMD, flush_word(0, CLEAN), 0, value);
      flush_begin(FLUSH_CLEAN, SEL_PART, part, '0, '0, '0);
      polls = 0;
      do begin
        apb_next(0, REG_FLUSH_STATUS, '0, 0, value);
        polls++;
      end while (value[0] && polls < 20000);
      if (value[0])
        tb_error($sformatf("round %0d: CLEAN still busy after %0d polls", round, polls));
      if (!value[1]) tb_error($sformatf("round %0d: CLEAN finished without DONE", round));
      flush_finish();
    end
    apb_next(1, REG_FLUSH_CMD, flush_word(0, op), alone, value);
    flush_begin(flush_op_e'(op), SEL_PART, part, '0, '0, '0);
    if (gap > 0) wait_cycles(gap);

    if (follow == FOLLOW_POLL) begin
      for (int n = 0; n < 12; n++) begin
        if (n % 2 == 0) begin
          apb_next(0, REG_FLUSH_STATUS, '0, n == 11, value);
          if (!value[0] || value[1])
            tb_error($sformatf(
                     "round %0d: FLUSH_STATUS read %0d after the command shows busy %0d done %0d",
                     round,
                     n,
                     value[0],
                     value[1]
                     ));
        end else begin
          apb_next(0, REG_STATUS, '0, n == 11, value);
          if (!value[3])
            tb_error($sformatf(
                     "round %0d: STATUS read %0d after the command shows FLUSH_BUSY clear", round, n
                     ));
        end
      end
    end
    if (follow == FOLLOW_COMMAND) apb_next(1, REG_FLUSH_CMD, second, 1, value);
    slc_wait_idle();
  endtask

  task automatic test_flush_idle_window();
    la_t own[$];
    la_t kept[$];
    int part;
    int other;
    int rounds;
    watchdog_limit = cycle + 400000;
    rounds = knob("rounds", 12);
    part = 5;
    other = 6;
    wait_init();
    cover_start();
    slc_part_set(part, 16'h00FF);
    slc_part_set(other, 16'hFF00);
    slc_commit();
    for (int slice = 0; slice < NSLICES; slice++) begin
      for (int set = 0; set < 4; set++) begin
        for (int i = 0; i < 4; i++) own.push_back(make_line(slice, 600 + 37 * set, 20 + i));
        kept.push_back(make_line(slice, 600 + 37 * set, 40));
      end
    end
    foreach (kept[i]) submit(line_write(i % NPORTS, 2, kept[i], other));
    wait_quiet();

    // The way selector holds every way, so a second command that slipped in
    // as a way flush would remove lines of the other partition as well
    apb_write(REG_FLUSH_SEL, {12'b0, 4'(part), 16'hFFFF});
    apb_write(REG_FLUSH_BASE_LO, '0);
    apb_write(REG_FLUSH_BASE_HI, '0);
    apb_write(REG_FLUSH_SIZE_LO, '0);
    apb_write(REG_FLUSH_SIZE_HI, '0);

    for (int round = 0; round < rounds; round++) begin
      flush_kind_e op;
      follow_e follow;
      logic [31:0] second;
      longint hits_before;
      longint misses_before;
      longint hits_after;
      longint misses_after;
      axi_txn reads[$];
      int gap;
      int dirty;
      string how;

      // Rounds: wait at once, two polls, six command gaps, a chain, and the same with INV
      case (round % 12)
        0, 11: follow = FOLLOW_NONE;
        1, 2: follow = FOLLOW_POLL;
        10: follow = FOLLOW_CHAIN;
        default: follow = FOLLOW_COMMAND;
      endcase
      gap = (follow == FOLLOW_POLL) ? round - 1 : ((follow == FOLLOW_COMMAND) ? round - 3 : 0);
      op = (round % 4 == 3) ? INV : CLEAN_INV;
      second = (round % 2 == 0) ? flush_word(2, INV) : flush_word(0, CLEAN_INV);
      case (follow)
        FOLLOW_NONE: how = "wait for idle right after the command";
        FOLLOW_POLL: how = $sformatf("status polled back to back from %0d cycles after it", gap);
        FOLLOW_CHAIN: how = "written right after a CLEAN's BUSY cleared";
        default: how = $sformatf("second command %0d cycles after the first", gap);
      endcase

      // Half of the partition's lines dirty, the rest clean
      dirty = 0;
      foreach (own[i]) begin
        if (i % 2 == round % 2) begin
          submit(line_write(i % NPORTS, 3, own[i], part));
          dirty++;
        end else begin
          submit(line_read(i % NPORTS, 3, own[i], part));
        end
      end
      wait_quiet();
      if (model_lines_of(part) != own.size())
        tb_error($sformatf(
                 "round %0d: the model holds %0d lines of partition %0d, %0d were loaded",
                 round,
                 model_lines_of(
                   part
                 ),
                 part,
                 own.size()
                 ));
      clear_flush_status();

      flush_round(round, part, op, follow, gap, second);

      check_flush_status(0, 1, follow == FOLLOW_COMMAND, $sformatf("after round %0d", round));
      if (model_lines_of(part) != 0)
        tb_error($sformatf(
                 "round %0d: %0d lines of partition %0d remain after the flush",
                 round,
                 model_lines_of(
                   part
                 ),
                 part
                 ));
      check_occupancy(part, 0);
      foreach (kept[i])
      if (model_way(kept[i]) < 0)
        tb_error($sformatf(
                 "round %0d: line %09h of partition %0d was removed", round, kept[i], other));

      // Every line of the partition must miss now, and the reads load it clean again
      slc_hits(part, hits_before);
      slc_misses(part, misses_before);
      foreach (own[i]) begin
        reads.push_back(line_read(i % NPORTS, 4, own[i], part));
        submit(reads[$]);
      end
      wait_quiet();
      foreach (reads[i])
      if (reads[i].ops[0].outcome != OUT_RD_MISS)
        tb_error($sformatf(
                 "round %0d: read of flushed line %09h committed as outcome %0d",
                 round,
                 reads[i].ops[0].line,
                 reads[i].ops[0].outcome
                 ));
      slc_hits(part, hits_after);
      slc_misses(part, misses_after);
      if (hits_after != hits_before || misses_after - misses_before != own.size())
        tb_error($sformatf(
                 "round %0d: reading back %0d flushed lines moved RD_HITS%0d by %0d and RD_MISSES%0d by %0d",
                 round,
                 own.size(),
                 part,
                 hits_after - hits_before,
                 part,
                 misses_after - misses_before
                 ));
      tb_note($sformatf(
              "round %0d: %s of partition %0d with %0d dirty lines, %s",
              round,
              op.name(),
              part,
              dirty,
              how
              ));
      clear_flush_status();
    end
    cover_need(OUT_FLUSH_INV, "lines of the partition removed");
    cover_need(OUT_FLUSH_CLEAN, "lines cleaned by the chained CLEAN");
    check_counters();
  endtask

  `TB_TEST(hit_adjacent)
  `TB_TEST(rready_stall)
  `TB_TEST(flush_idle_window)
