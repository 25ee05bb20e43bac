  // WRITE, WRITE-BACK, FORWARD AND FILL THROUGHPUT
  localparam string PERF_TEST_NAMES = "write_bandwidth writeback_bandwidth forward_bandwidth fill_bandwidth walk_hit_latency";

  // A read finds the full line of a write-back entry only while the forward
  // queue of its slice holds at most two reads, so a slice with at most three
  // reads open never parks one of them.
  localparam int FORWARD_OPEN = 3;

  // Sets of the write-back stream, four per port in every slice
  localparam int WB_SETS = 4;
  localparam int WB_FIRST_SET = 200;
  localparam int FORWARD_SET = 300;

  longint req_w_beats[NPORTS];
  axi_txn perf_txns[$];
  int slice_open[NSLICES];
  la_t forward_lines[$];

  always @(posedge clk) begin
    if (rst_n)
      for (int port = 0; port < NPORTS; port++)
      if (s_wvalid[port] && s_wready[port]) req_w_beats[port]++;
  end

  // STREAM LINES
  // Write hits walk 256 resident lines per port. The write-back stream gives
  // every port four sets of its own in each slice and a new tag per pass, so
  // once the sets are full every write misses and evicts a dirty line.
  function automatic la_t perf_write_line(bit evict, int port, int n);
    int k;
    if (!evict) return la_t'(sweep_base(port) >> 6) + la_t'(n % 256);
    k = n / NSLICES;
    return make_line(
      n % NSLICES, WB_FIRST_SET + port * WB_SETS + k % WB_SETS, longint'(1 + k / WB_SETS)
    );
  endfunction

  function automatic la_t perf_fill_line(int phase, int port, int n);
    return la_t'(34'h200000) + la_t'(phase * 65536 + port * 16384 + n);
  endfunction

  function automatic longint mem_w_total();
    longint total;
    total = 0;
    for (int m = 0; m < NMEM; m++) total += mem_w_beats[m];
    return total;
  endfunction

  // Outcomes of the stream ops that differ from the one expected
  function automatic int perf_other_outcomes(outcome_e expected, output int parks);
    int other;
    other = 0;
    parks = 0;
    foreach (perf_txns[i]) begin
      foreach (perf_txns[i].ops[j]) begin
        if (perf_txns[i].ops[j].outcome != int'(expected)) other++;
        if (perf_txns[i].ops[j].parked) parks++;
      end
    end
    return other;
  endfunction

  // WRITE STREAMS
  // Each port writes whole lines with at most four bursts queued ahead of AW.
  // The figures are W beats taken at the request ports and at the memory ports.
  task automatic write_streams(bit evict, int first, int ramp, int window,
                               output real port_bw[NPORTS], output real mem_bw[NMEM]);
    longint port_start[NPORTS];
    longint mem_start[NMEM];
    perf_txns.delete();
    stream_stop = 0;
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            axi_txn open_list[$];
            int n;
            n = first;
            while (!stream_stop) begin
              axi_txn t;
              if (open_count(open_list) >= 64 || aw_queue[p].size() >= 4) begin
                @(posedge clk);
                continue;
              end
              t = line_write(p, n % 8, perf_write_line(evict, p, n), 0);
              submit(t);
              open_list.push_back(t);
              perf_txns.push_back(t);
              n++;
            end
            wait_all(open_list);
            workers--;
          end
        join_none
      end
      begin
        wait_cycles(ramp);
        for (int port = 0; port < NPORTS; port++) port_start[port] = req_w_beats[port];
        for (int m = 0; m < NMEM; m++) mem_start[m] = mem_w_beats[m];
        wait_cycles(window);
        for (int port = 0; port < NPORTS; port++)
        port_bw[port] = real'(req_w_beats[port] - port_start[port]) * BUS_BYTES / window;
        for (int m = 0; m < NMEM; m++)
        mem_bw[m] = real'(mem_w_beats[m] - mem_start[m]) * BUS_BYTES / window;
        stream_stop = 1;
      end
    join
    wait_workers();
    wait_quiet();
  endtask

  // WRITE-HIT BANDWIDTH
  task automatic test_write_bandwidth();
    real port_bw[NPORTS];
    real mem_bw[NMEM];
    real bandwidth;
    longint reads_before;
    longint writes_before;
    int window;
    int other;
    int parks;
    window = knob("window", 3000);
    wait_init();

    // Warm-up installs every line dirty with a full-line write miss
    for (int n = 0; n < 256; n++) begin
      for (int port = 0; port < NPORTS; port++) begin
        while (aw_queue[port].size() >= 8) @(posedge clk);
        submit(line_write(port, n % 8, perf_write_line(0, port, n), 0));
      end
    end
    wait_quiet();
    reads_before = mem_reads;
    writes_before = mem_w_total();
    cover_start();

    write_streams(0, 0, 400, window, port_bw, mem_bw);
    bandwidth = 0;
    for (int port = 0; port < NPORTS; port++) begin
      tb_note($sformatf("port %0d wrote %.1f B/cycle of %0d", port, port_bw[port], BUS_BYTES));
      bandwidth += port_bw[port];
    end
    tb_note($sformatf(
            "write-hit bandwidth %.1f B/cycle of %0d at the request ports, %0d line writes",
            bandwidth,
            NPORTS * BUS_BYTES,
            perf_txns.size()
            ));
    figure("write_hit_bw_64b", $sformatf("%.1f", bandwidth), "B/cycle", "none");

    // Each port holds at most 16 bursts from their split to B
    begin
      longint total;
      longint longest;
      total = 0;
      longest = 0;
      foreach (perf_txns[i]) begin
        total += perf_txns[i].t_done - perf_txns[i].t_addr;
        if (perf_txns[i].t_done - perf_txns[i].t_addr > longest)
          longest = perf_txns[i].t_done - perf_txns[i].t_addr;
      end
      tb_note($sformatf(
              "AW handshake to B: %.1f cycles on average, %0d at most, so 16 bursts allow %.1f B/cycle per port",
              real'(total) / perf_txns.size(),
              longest,
              16.0 * 64.0 * perf_txns.size() / real'(total)
              ));
    end

    other = perf_other_outcomes(OUT_WR_HIT, parks);
    if (other != 0) tb_error($sformatf("%0d writes of the resident stream did not hit", other));
    if (parks != 0) tb_error($sformatf("%0d writes of the resident stream parked", parks));
    if (mem_reads != reads_before || mem_w_total() != writes_before)
      tb_error("the resident write stream reached memory");
    if (bandwidth <= 0) tb_error("no write data taken in the window");
    if (bandwidth > real'(NPORTS * BUS_BYTES))
      tb_error($sformatf("%.1f B/cycle exceeds the request ports", bandwidth));
    cover_need(OUT_WR_HIT, "full-line write hits");
    check_counters();
  endtask

  // WRITE-BACK BANDWIDTH
  // The memory ports move one write beat per cycle each. The stream offers
  // twice that in dirty victims, so they must be busy in every cycle of the
  // window, less one line per port where the window cuts a burst.
  task automatic test_writeback_bandwidth();
    real port_bw[NPORTS];
    real mem_bw[NMEM];
    real input_bw;
    real bandwidth;
    real target;
    longint reads_before;
    longint writes_before;
    longint victims_before;
    longint write_backs;
    int fill;
    int window;
    int b_latency;
    window = knob("window", 4000);
    b_latency = knob("b_latency", 8);
    wait_init();
    mem_b_lat_min = b_latency;
    mem_b_lat_max = b_latency;

    // Fill the stream's sets with dirty lines
    fill = NWAYS * WB_SETS * NSLICES;
    for (int n = 0; n < fill; n++) begin
      for (int port = 0; port < NPORTS; port++) begin
        while (aw_queue[port].size() >= 8) @(posedge clk);
        submit(line_write(port, n % 8, perf_write_line(1, port, n), 0));
      end
    end
    wait_quiet();
    if (mem_w_total() != 0) tb_error("the fill of the write-back sets evicted lines");
    reads_before = mem_reads;
    writes_before = mem_w_total();
    victims_before = outcome_count[OUT_WR_MISS_FULL];
    cover_start();

    write_streams(1, fill, 1000, window, port_bw, mem_bw);
    input_bw = 0;
    foreach (port_bw[port]) input_bw += port_bw[port];
    bandwidth = 0;
    for (int m = 0; m < NMEM; m++) begin
      tb_note($sformatf("memory port %0d wrote %.2f B/cycle of %0d", m, mem_bw[m], BUS_BYTES));
      bandwidth += mem_bw[m];
    end
    target = real'(NMEM * BUS_BYTES * (window - MEM_BEATS)) / window;
    tb_note($sformatf(
            "write-back bandwidth %.2f B/cycle of %0d with B after %0d cycles, request ports wrote %.1f B/cycle",
            bandwidth,
            NMEM * BUS_BYTES,
            b_latency,
            input_bw
            ));
    figure("writeback_bw_64b", $sformatf("%.2f", bandwidth), "B/cycle", $sformatf(">= %.2f", target
           ));
    for (int m = 0; m < NMEM; m++) begin
      if (mem_bw[m] < real'(BUS_BYTES * (window - MEM_BEATS)) / window)
        tb_error($sformatf(
                 "memory port %0d wrote %.2f B/cycle, below one beat per cycle less one line in the window",
                 m,
                 mem_bw[m]
                 ));
    end

    // Every write of the stream missed and wrote its dirty victim back
    write_backs = (mem_w_total() - writes_before) / MEM_BEATS;
    if (outcome_count[OUT_WR_MISS_FULL] - victims_before != longint'(perf_txns.size()))
      tb_error($sformatf(
               "%0d of %0d stream writes missed",
               outcome_count[OUT_WR_MISS_FULL] - victims_before,
               perf_txns.size()
               ));
    if (write_backs != longint'(perf_txns.size()))
      tb_error(
        $sformatf(
        "%0d write-backs for %0d write misses into full dirty sets", write_backs, perf_txns.size()
        ));
    if (mem_reads != reads_before) tb_error("full-line write misses read memory");
    mem_b_lat_min = -1;
    mem_b_lat_max = -1;
    cover_need(OUT_WR_MISS_FULL, "full-line write misses evicting dirty lines");
    check_counters();
  endtask

  // FORWARD BANDWIDTH
  // Dirty victims are sent to memory and their B responses held, and the
  // chosen ports then read them again and again, with at most FORWARD_OPEN
  // reads open per slice over all ports.
  function automatic void retire_reads(ref axi_txn list[$]);
    axi_txn keep[$];
    foreach (list[i]) begin
      if (list[i].done) slice_open[slice_of(list[i].ops[0].line)]--;
      else keep.push_back(list[i]);
    end
    list = keep;
  endfunction

  task automatic forward_stream(int ports, int slice, int ramp, int window,
                                output real port_bw[NPORTS]);
    longint start[NPORTS];
    la_t lines[$];
    foreach (forward_lines[i])
      if (slice < 0 || slice_of(forward_lines[i]) == slice) lines.push_back(forward_lines[i]);
    foreach (slice_open[s]) slice_open[s] = 0;
    perf_txns.delete();
    stream_stop = 0;
    fork
      for (int port = 0; port < ports; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            axi_txn open_list[$];
            int cursor;
            int n;
            cursor = (p * 5) % lines.size();
            n = 0;
            while (!stream_stop) begin
              axi_txn t;
              int tries;
              retire_reads(open_list);
              tries = 0;
              while (tries < lines.size() && slice_open[slice_of(
                lines[cursor]
              )] >= FORWARD_OPEN) begin
                cursor = (cursor + 1) % lines.size();
                tries++;
              end
              if (ar_queue[p].size() >= 4 || tries == lines.size()) begin
                @(posedge clk);
                continue;
              end
              t = line_read(p, n % 16, lines[cursor], 0);
              slice_open[slice_of(lines[cursor])]++;
              submit(t);
              open_list.push_back(t);
              perf_txns.push_back(t);
              cursor = (cursor + 1) % lines.size();
              n++;
            end
            wait_all(open_list);
            workers--;
          end
        join_none
      end
      begin
        wait_cycles(ramp);
        for (int port = 0; port < NPORTS; port++) start[port] = req_r_beats[port];
        wait_cycles(window);
        for (int port = 0; port < NPORTS; port++)
        port_bw[port] = real'(req_r_beats[port] - start[port]) * BUS_BYTES / window;
        stream_stop = 1;
      end
    join
    wait_workers();
  endtask

  task automatic check_forwards(string phase);
    int other;
    int parks;
    other = perf_other_outcomes(OUT_RD_FORWARD, parks);
    if (other != 0)
      tb_error($sformatf("%0d reads of the %s phase were not forwarded", other, phase));
    if (parks != 0)
      tb_error($sformatf(
               "%0d reads of the %s phase parked with at most %0d reads open in their slice",
               parks,
               phase,
               FORWARD_OPEN
               ));
  endtask

  task automatic test_forward_bandwidth();
    real port_bw[NPORTS];
    real bandwidth;
    la_t lines[$];
    la_t by_slice[NSLICES][$];
    int window;
    window = knob("window", 2000);
    wait_init();
    cover_start();

    // Sixteen dirty lines in one set of every slice, then sixteen more to
    // evict them while B responses are held
    for (int slice = 0; slice < NSLICES; slice++)
      set_lines(slice, FORWARD_SET, 2 * NWAYS, 1, lines);
    for (int i = 0; i < NWAYS; i++)
      for (int slice = 0; slice < NSLICES; slice++)
        submit(line_write((i + slice) % NPORTS, 1, lines[slice*2*NWAYS+i], 0));
    wait_quiet();
    mem_hold_b = 1;
    for (int i = NWAYS; i < 2 * NWAYS; i++)
      for (int slice = 0; slice < NSLICES; slice++)
        submit(line_write((i + slice) % NPORTS, 1, lines[slice*2*NWAYS+i], 0));
    while (open_txns > 0) @(posedge clk);
    begin
      int unsent;
      do begin
        wait_cycles(8);
        unsent = 0;
        foreach (wb_open[line]) if (!wb_open[line].sent) unsent++;
      end while (unsent > 0);
    end
    foreach (wb_open[line])
      if (!wb_open[line].around && wb_open[line].b_cycle < 0)
        by_slice[wb_open[line].slice].push_back(line);
    foreach (by_slice[s])
      if (by_slice[s].size() != NWB)
        tb_error(
          $sformatf(
          "slice %0d holds %0d dirty victims with B held, expected %0d", s, by_slice[s].size(), NWB
          ));

    // Consecutive reads go to different slices
    forward_lines.delete();
    for (int i = 0; i < NWB; i++)
      for (int s = 0; s < NSLICES; s++)
        if (i < by_slice[s].size()) forward_lines.push_back(by_slice[s][i]);

    // One port over every slice
    forward_stream(1, -1, 200, window, port_bw);
    check_forwards("one-port");
    tb_note($sformatf(
            "port 0 alone read %.1f B/cycle of forwards over %0d slices, port limit %0d",
            port_bw[0],
            NSLICES,
            BUS_BYTES
            ));
    figure("forward_bw_one_port", $sformatf("%.1f", port_bw[0]), "B/cycle", "none");

    // Every port over every slice
    forward_stream(NPORTS, -1, 200, window, port_bw);
    check_forwards("all-port");
    bandwidth = 0;
    for (int port = 0; port < NPORTS; port++) begin
      tb_note($sformatf(
              "port %0d read %.1f B/cycle of forwards with every port reading", port, port_bw[port]
              ));
      bandwidth += port_bw[port];
    end
    figure("forward_bw_all_ports", $sformatf("%.1f", bandwidth), "B/cycle", "none");

    // One port from one slice
    forward_stream(1, 0, 200, window, port_bw);
    check_forwards("one-slice");
    tb_note($sformatf("port 0 read %.1f B/cycle of forwards from slice 0 alone", port_bw[0]));
    figure("forward_bw_one_slice", $sformatf("%.1f", port_bw[0]), "B/cycle", "none");

    mem_hold_b = 0;
    wait_quiet();
    cover_need(OUT_RD_FORWARD, "reads forwarded from write-back entries");
    check_counters();
  endtask

  // FILL BANDWIDTH
  // Reads of new lines, each answered from its MSHR after a fill with a short
  // memory latency, first from one port and then from every port.
  task automatic fill_stream(int phase, int ports, int ramp, int window,
                             output real port_bw[NPORTS], output real mem_bw);
    longint start[NPORTS];
    longint mem_start;
    perf_txns.delete();
    stream_stop = 0;
    fork
      for (int port = 0; port < ports; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            axi_txn open_list[$];
            int n;
            n = 0;
            while (!stream_stop) begin
              axi_txn t;
              if (ar_queue[p].size() >= 4) begin
                @(posedge clk);
                continue;
              end
              t = line_read(p, n % 16, perf_fill_line(phase, p, n), 0);
              submit(t);
              open_list.push_back(t);
              perf_txns.push_back(t);
              n++;
              void'(open_count(open_list));
            end
            wait_all(open_list);
            workers--;
          end
        join_none
      end
      begin
        wait_cycles(ramp);
        for (int port = 0; port < NPORTS; port++) start[port] = req_r_beats[port];
        mem_start = 0;
        for (int m = 0; m < NMEM; m++) mem_start += mem_r_beats[m];
        wait_cycles(window);
        for (int port = 0; port < NPORTS; port++)
        port_bw[port] = real'(req_r_beats[port] - start[port]) * BUS_BYTES / window;
        mem_bw = -real'(mem_start);
        for (int m = 0; m < NMEM; m++) mem_bw += real'(mem_r_beats[m]);
        mem_bw = mem_bw * BUS_BYTES / window;
        stream_stop = 1;
      end
    join
    wait_workers();
    wait_quiet();
  endtask

  task automatic check_fills(string phase);
    int other;
    int parks;
    other = perf_other_outcomes(OUT_RD_MISS, parks);
    if (other != 0) tb_error($sformatf("%0d reads of the %s phase did not miss", other, phase));
    tb_note($sformatf("%0d of %0d reads of the %s phase parked", parks, perf_txns.size(), phase));
  endtask

  task automatic test_fill_bandwidth();
    real port_bw[NPORTS];
    real mem_bw;
    real bandwidth;
    longint misses_before;
    longint reads_before;
    int window;
    int latency;
    window = knob("window", 3000);
    latency = knob("latency", 10);
    wait_init();
    cover_start();
    set_latency(latency, latency);
    misses_before = fetch_misses();
    reads_before = mem_reads;

    fill_stream(0, 1, 500, window, port_bw, mem_bw);
    check_fills("one-port");
    tb_note($sformatf(
            "port 0 alone read %.1f B/cycle of fills, port limit %0d, memory %.1f B/cycle",
            port_bw[0],
            BUS_BYTES,
            mem_bw
            ));
    figure("fill_bw_one_port", $sformatf("%.1f", port_bw[0]), "B/cycle", "none");

    fill_stream(1, NPORTS, 500, window, port_bw, mem_bw);
    check_fills("all-port");
    bandwidth = 0;
    for (int port = 0; port < NPORTS; port++) begin
      tb_note($sformatf(
              "port %0d read %.1f B/cycle of fills with every port reading", port, port_bw[port]));
      bandwidth += port_bw[port];
    end
    tb_note($sformatf(
            "every port read %.1f B/cycle of fills, memory ports %.1f B/cycle of %0d",
            bandwidth,
            mem_bw,
            NMEM * BUS_BYTES
            ));
    figure("fill_bw_all_ports", $sformatf("%.1f", bandwidth), "B/cycle", "none");

    if (fetch_misses() - misses_before != mem_reads - reads_before)
      tb_error($sformatf(
               "%0d fetching misses in the trace against %0d memory reads",
               fetch_misses() - misses_before,
               mem_reads - reads_before
               ));
    set_latency(20, 40);
    cover_need(OUT_RD_MISS, "read misses filled from memory");
    check_counters();
  endtask

  // READ HITS BEHIND A WALK STEP
  // One line of slice 0 in each of nine sets far apart. An idle walker issues
  // its steps at the same cycles of every pass, so a pass without traffic gives
  // the spacing of the walk steps. Reads in the idle part of a pass, far from
  // any walk step, give the delay from the AR handshake to T0 (their commit
  // less four cycles, T0 to T4). In each timed pass a read's AR is then placed
  // from the take of the walk step WALK_HIT_LEAD sets before its own, so that
  // its line op reaches T0 a chosen 0 to 8 cycles after the walk step of its
  // set is taken. The test needs every one of these offsets reached, and every
  // read hit within the unloaded read-hit latency of 16 cycles.
  localparam int WALK_HIT_SLICE = 0;
  localparam int WALK_HIT_OFFSETS = 9;
  localparam int WALK_HIT_LEAD = 16;
  localparam int WALK_HIT_TARGET = 16;

  // Take and commit of every walk step of one slice, keyed by pass * NSETS + set.
  // A pass is counted from the take of its walk step of set 0. Commits are given
  // in the cycle of the commit, one before the record shows.
  int walk_hit_pass;
  longint walk_hit_take[int];
  longint walk_hit_commit[int];
  bit walk_hit_stop;

  task automatic walk_hit_log(int slice);
    walk_hit_pass = 0;
    walk_hit_take.delete();
    walk_hit_commit.delete();
    walk_hit_stop = 0;
    fork
      begin
        longint last_take;
        last_take = -1;
        while (!walk_hit_stop) begin
          @(posedge clk);
          foreach (tb_walk_pkg::walk_taken[slice][i]) begin
            tb_walk_pkg::walk_take_t step;
            step = tb_walk_pkg::walk_taken[slice][i];
            if (step.take <= last_take) continue;
            last_take = step.take;
            if (step.set == 0) walk_hit_pass++;
            walk_hit_take[walk_hit_pass*NSETS+step.set] = step.take;
          end
          if (trace[slice].valid && trace[slice].op == OP_WALK)
            walk_hit_commit[walk_hit_pass*NSETS+int'(trace[slice].set)] = cycle - 1;
        end
      end
    join_none
  endtask

  task automatic walk_hit_next_pass(output int pass);
    int now;
    now = walk_hit_pass;
    while (walk_hit_pass == now) @(posedge clk);
    pass = walk_hit_pass;
  endtask

  task automatic walk_hit_wait_take(int pass, int set, output longint take);
    while (!walk_hit_take.exists(pass * NSETS + set) && walk_hit_pass <= pass) @(posedge clk);
    take = walk_hit_take.exists(pass * NSETS + set) ? walk_hit_take[pass*NSETS+set] : -1;
  endtask

  function automatic longint walk_hit_commit_of(int pass, int set);
    return walk_hit_commit.exists(pass * NSETS + set) ? walk_hit_commit[pass*NSETS+set] : -1;
  endfunction

  // One read of a whole line whose AR handshake comes to_ar cycles after the
  // clock edge of cycle decide. The burst is submitted at the falling edge
  // before the requester's next rising edge.
  task automatic walk_hit_read(la_t line, longint decide, output axi_txn t);
    t = line_read(0, 1, line, 0);
    if (cycle >= decide) begin
      tb_error($sformatf("read of line %09h planned for cycle %0d, now %0d", line, decide, cycle));
      decide = cycle + 1;
    end
    while (cycle < decide) @(posedge clk);
    @(negedge clk);
    submit(t);
    wait_txn(t);
    if (t.ops.size() != 1 || t.ops[0].outcome != OUT_RD_HIT)
      tb_error($sformatf("read of resident line %09h did not hit", line));
  endtask

  task automatic test_walk_hit_latency();
    la_t lines[$];
    int sets[$];
    longint spacing[WALK_HIT_OFFSETS];  // take of a set's walk step after that of its lead set
    longint to_ar;  // decision edge to AR handshake
    longint to_t0;  // AR handshake to T0
    longint calib_worst;
    longint worst;
    longint calib_end;
    int worst_offset;
    int reached[WALK_HIT_OFFSETS];
    int late_reads;
    int reads;
    int rounds;
    int pass;
    wait_init();
    rounds = knob("rounds", 2);
    set_latency(10, 10);
    for (int i = 0; i < WALK_HIT_OFFSETS; i++) begin
      sets.push_back(100 * (i + 1));
      lines.push_back(make_line(WALK_HIT_SLICE, 100 * (i + 1), 'h56));
    end
    foreach (lines[i]) submit(line_read(0, 1, lines[i], 0));
    wait_quiet();
    walk_hit_log(WALK_HIT_SLICE);

    // A pass of the walker alone
    walk_hit_next_pass(pass);
    while (walk_hit_commit_of(pass, NSETS - 1) < 0) @(posedge clk);
    foreach (sets[i]) begin
      longint lead;
      longint own;
      longint committed;
      lead = walk_hit_take[pass*NSETS+sets[i]-WALK_HIT_LEAD];
      own = walk_hit_take[pass*NSETS+sets[i]];
      committed = walk_hit_commit_of(pass, sets[i]);
      spacing[i] = own - lead;
      tb_note($sformatf(
              "idle pass %0d: walk step of set %0d taken %0d, committed %0d, %0d cycles after set %0d",
              pass,
              sets[i],
              own,
              committed,
              spacing[i],
              sets[i] - WALK_HIT_LEAD
              ));
    end

    // Reads between the last walk step of the pass and the first of the next
    to_ar = -1;
    to_t0 = -1;
    calib_worst = 0;
    wait_cycles(50);
    foreach (lines[i]) begin
      axi_txn t;
      longint decide;
      longint arrive;
      @(posedge clk);
      decide = cycle + 1;
      walk_hit_read(lines[i], decide, t);
      arrive = t.ops[0].commit_cycle - 1 - 4 - t.t_addr;
      if (to_ar < 0) begin
        to_ar = t.t_addr - decide;
        to_t0 = arrive;
      end else if (t.t_addr - decide != to_ar || arrive != to_t0) begin
        tb_error($sformatf(
                 "read of set %0d far from the walker: AR %0d and T0 %0d cycles after, the first read gave %0d and %0d",
                 sets[i],
                 t.t_addr - decide,
                 arrive,
                 to_ar,
                 to_t0
                 ));
      end
      if (t.t_first - t.t_addr > calib_worst) calib_worst = t.t_first - t.t_addr;
      calib_end = t.t_done;
      wait_cycles(20);
    end
    tb_note($sformatf(
            "reads far from the walker: AR %0d cycles after the decision edge, T0 %0d cycles after AR, latency at most %0d cycles",
            to_ar,
            to_t0,
            calib_worst
            ));
    if (calib_worst > WALK_HIT_TARGET)
      tb_error($sformatf("read hits far from the walker took %0d cycles", calib_worst));
    walk_hit_next_pass(pass);
    if (walk_hit_take[pass*NSETS] <= calib_end)
      tb_error($sformatf(
               "walk step of set 0 taken in cycle %0d, before the reads far from the walker ended in %0d",
               walk_hit_take[pass*NSETS],
               calib_end
               ));

    // Timed passes. Later rounds go again over the offsets not reached.
    foreach (reached[k]) reached[k] = 0;
    worst = 0;
    worst_offset = -1;
    late_reads = 0;
    reads = 0;
    for (int round = 0; round < rounds + 2; round++) begin
      int missing[$];
      foreach (reached[k]) if (reached[k] == 0) missing.push_back(k);
      if (round >= rounds && missing.size() == 0) break;
      if (round > 0) walk_hit_next_pass(pass);
      foreach (sets[i]) begin
        axi_txn t;
        longint lead;
        longint take;
        longint decide;
        longint arrive;
        longint latency;
        longint committed;
        int aim;
        int offset;
        aim = (i + round) % WALK_HIT_OFFSETS;
        if (round >= rounds && missing.size() > 0) aim = missing[i%missing.size()];
        walk_hit_wait_take(pass, sets[i] - WALK_HIT_LEAD, lead);
        if (lead < 0) begin
          tb_error($sformatf("pass %0d has no walk step of set %0d", pass, sets[i] - WALK_HIT_LEAD
                   ));
          continue;
        end
        decide = lead + spacing[i] + aim - to_t0 - to_ar;
        walk_hit_read(lines[i], decide, t);
        walk_hit_wait_take(pass, sets[i], take);
        arrive = t.t_addr + to_t0;
        offset = int'(arrive - take);
        latency = t.t_first - t.t_addr;
        committed = walk_hit_commit_of(pass, sets[i]);
        reads++;
        if (take >= 0 && offset >= 0 && offset < WALK_HIT_OFFSETS) reached[offset]++;
        if (latency > WALK_HIT_TARGET) late_reads++;
        if (latency > worst) begin
          worst = latency;
          worst_offset = offset;
        end
        tb_note($sformatf(
                "pass %0d set %0d: offset %0d (aimed %0d) latency %0d cycles; walk step taken %0d, committed %0d; AR %0d, T0 %0d, commit %0d, first R %0d",
                pass,
                sets[i],
                offset,
                aim,
                latency,
                take,
                committed,
                t.t_addr,
                arrive,
                t.ops[0].commit_cycle - 1,
                t.t_first
                ));
      end
    end
    walk_hit_stop = 1;

    foreach (reached[k]) begin
      tb_note($sformatf("offset %0d after the walk step: %0d reads", k, reached[k]));
      if (reached[k] == 0)
        tb_error($sformatf("no read reached T0 %0d cycles after the walk step of its set", k));
    end
    tb_note($sformatf(
            "read hits behind a walk step of their set: %0d reads, worst %0d cycles at offset %0d, %0d over %0d cycles",
            reads,
            worst,
            worst_offset,
            late_reads,
            WALK_HIT_TARGET
            ));
    figure("read_hit_latency_walk_step", $sformatf("%0d", worst), "cycles", $sformatf(
           "<= %0d", WALK_HIT_TARGET));
    if (worst > WALK_HIT_TARGET)
      tb_error($sformatf(
               "%0d of %0d read hits behind a walk step of their set took over %0d cycles, worst %0d at offset %0d",
               late_reads,
               reads,
               WALK_HIT_TARGET,
               worst,
               worst_offset
               ));
    set_latency(20, 40);
    check_counters();
  endtask

  `TB_TEST(write_bandwidth)
  `TB_TEST(writeback_bandwidth)
  `TB_TEST(forward_bandwidth)
  `TB_TEST(fill_bandwidth)
  `TB_TEST(walk_hit_latency)
