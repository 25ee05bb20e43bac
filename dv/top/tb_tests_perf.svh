  // WRITE, WRITE-BACK, FORWARD AND FILL THROUGHPUT
  localparam string PERF_TEST_NAMES = "write_bandwidth writeback_bandwidth forward_bandwidth fill_bandwidth walk_hit_latency walk_write_hit_latency walk_scrub_hit_latency";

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

  // Reads of one phase against the 16-cycle target
  typedef struct {
    int reads;
    int late;
    int ahead;  // reads that found a planted tag error before the walk step
    longint worst;
    int worst_set;
    int worst_offset;
  } walk_hit_stats_t;

  // Counts one read, with an error for each of the first error_limit late ones
  function automatic void walk_hit_tally(ref walk_hit_stats_t stats, input string label, int pass,
                                         int set, int offset, longint latency, int error_limit);
    stats.reads++;
    if (latency > stats.worst) begin
      stats.worst = latency;
      stats.worst_set = set;
      stats.worst_offset = offset;
    end
    if (latency <= WALK_HIT_TARGET) return;
    stats.late++;
    if (stats.late <= error_limit)
      tb_error($sformatf(
               "%s: pass %0d, read of set %0d at offset %0d took %0d cycles, over %0d",
               label,
               pass,
               set,
               offset,
               latency,
               WALK_HIT_TARGET
               ));
  endfunction

  // Spacing of the walk steps in a pass without traffic, then the delays from
  // the decision edge to AR and from AR to T0 of reads between two passes.
  // Returns early in the pass after those reads.
  task automatic walk_hit_calibrate(la_t lines[$], int sets[$],
                                    output longint spacing[WALK_HIT_OFFSETS], output longint to_ar,
                                    output longint to_t0, output int pass);
    longint calib_worst;
    longint calib_end;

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
    calib_end = 0;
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
  endtask

  // Timed passes, the first of them the current pass. Later rounds go again
  // over the offsets not reached. With plant_ways given, a correctable tag
  // error is planted in that way of every set at the start of each pass, so
  // that the walk step of the set rewrites it.
  task automatic walk_hit_timed(string label, la_t lines[$], int sets[$], int plant_ways[$],
                                longint spacing[WALK_HIT_OFFSETS], longint to_ar, longint to_t0,
                                int rounds, int error_limit, inout int pass,
                                output walk_hit_stats_t stats, output int planted);
    int reached[WALK_HIT_OFFSETS];
    foreach (reached[k]) reached[k] = 0;
    stats = '{worst_offset: -1, worst_set: -1, default: 0};
    planted = 0;
    for (int round = 0; round < rounds + 2; round++) begin
      int missing[$];
      foreach (reached[k]) if (reached[k] == 0) missing.push_back(k);
      if (round >= rounds && missing.size() == 0) break;
      if (round > 0) walk_hit_next_pass(pass);
      foreach (plant_ways[i]) begin
        plant_tag_error(WALK_HIT_SLICE, sets[i], plant_ways[i], 1);
        planted++;
      end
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
        if (take >= 0 && offset >= 0 && offset < WALK_HIT_OFFSETS) reached[offset]++;

        // A read that commits ahead of the walk step corrects the planted
        // error itself, which costs it one cycle in T3, so it is allowed 17.
        if (plant_ways.size() > 0 && committed > t.ops[0].commit_cycle - 1) begin
          stats.ahead++;
          if (latency > WALK_HIT_TARGET + 1)
            tb_error($sformatf(
                     "%s: pass %0d, read of set %0d ahead of the walk step took %0d cycles, over %0d",
                     label,
                     pass,
                     sets[i],
                     latency,
                     WALK_HIT_TARGET + 1
                     ));
        end else begin
          walk_hit_tally(stats, label, pass, sets[i], offset, latency, error_limit);
        end
        tb_note($sformatf(
                "%spass %0d set %0d: offset %0d (aimed %0d) latency %0d cycles; walk step taken %0d, committed %0d; AR %0d, T0 %0d, commit %0d, first R %0d",
                (label == "") ? "" : {label, ", "},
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

    foreach (reached[k]) begin
      tb_note($sformatf("offset %0d after the walk step: %0d reads", k, reached[k]));
      if (reached[k] == 0)
        tb_error($sformatf("no read reached T0 %0d cycles after the walk step of its set", k));
    end
  endtask

  task automatic test_walk_hit_latency();
    la_t lines[$];
    int sets[$];
    int no_plants[$];
    longint spacing[WALK_HIT_OFFSETS];
    longint to_ar;
    longint to_t0;
    walk_hit_stats_t stats;
    int rounds;
    int pass;
    int planted;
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

    walk_hit_calibrate(lines, sets, spacing, to_ar, to_t0, pass);
    walk_hit_timed("", lines, sets, no_plants, spacing, to_ar, to_t0, rounds, 0, pass, stats,
                   planted);
    walk_hit_stop = 1;

    tb_note($sformatf(
            "read hits behind a walk step of their set: %0d reads, worst %0d cycles at offset %0d, %0d over %0d cycles",
            stats.reads,
            stats.worst,
            stats.worst_offset,
            stats.late,
            WALK_HIT_TARGET
            ));
    figure("read_hit_latency_walk_step", $sformatf("%0d", stats.worst), "cycles", $sformatf(
           "<= %0d", WALK_HIT_TARGET));
    if (stats.worst > WALK_HIT_TARGET)
      tb_error($sformatf(
               "%0d of %0d read hits behind a walk step of their set took over %0d cycles, worst %0d at offset %0d",
               stats.late,
               stats.reads,
               WALK_HIT_TARGET,
               stats.worst,
               stats.worst_offset
               ));
    set_latency(20, 40);
    check_counters();
  endtask

  // READ HITS WHILE WALK STEPS WRITE THEIR SETS
  // Idle lines make the walk steps of their sets write in every pass. In slc8
  // they belong to partition 1 with DECAY 1 and EPOCH_LOG2 12, and once dead
  // they are restamped in every pass. Partition 0 reads a line of each of nine
  // such sets, timed as in top_walk_hit_latency (own set). It then reads lines
  // of far sets one at a time while the walker restamps a run of consecutive
  // sets (restamp run). With +rewrite=1 the walk steps rewrite correctable tag
  // errors planted before the pass instead, in the own sets and in every set of
  // the run (rewrite run), which is the only way they write in slc2. Every read
  // must give its first R beat within 16 cycles.
  localparam int WALK_WRITE_OWN_FIRST = 384;  // own sets, 64 apart
  localparam int WALK_WRITE_RUN_MAX = WALK_WRITE_OWN_FIRST - 2 * WALK_HIT_LEAD;
  localparam int WALK_WRITE_FAR_FIRST = 1000;
  localparam int WALK_WRITE_FAR_LINES = 16;
  localparam int WALK_WRITE_ERRORS = 4;  // late reads reported one by one, per phase
  localparam longint WALK_WRITE_IDLE_TAG = 'hD00;

  task automatic walk_write_load(la_t lines[$], int part);
    foreach (lines[i]) begin
      int port;
      port = i % NPORTS;
      while (ar_queue[port].size() >= 8) @(posedge clk);
      submit(line_read(port, 2, lines[i], part));
    end
  endtask

  // Read hits of the far lines, one at a time with varied gaps, from the take
  // of the walk step of set first until the walk step of set last commits.
  // The offset of a read is its AR less that take. Walk commits of the run
  // between a read's AR and its first R are counted in met.
  task automatic walk_write_run(string label, la_t lines[$], int first, int last, int pass,
                                int start, ref walk_hit_stats_t stats, ref int met);
    longint take;
    longint decide;
    int n;
    walk_hit_wait_take(pass, first, take);
    if (take < 0) begin
      tb_error($sformatf("%s: pass %0d has no walk step of set %0d", label, pass, first));
      return;
    end
    decide = cycle + 1 + start;
    n = 0;
    forever begin
      axi_txn t;
      la_t line;
      longint latency;
      int read_set;
      int walked;
      int writes;
      if (walk_hit_pass != pass || walk_hit_commit_of(pass, last) >= 0) break;
      line = lines[n%lines.size()];
      read_set = set_of_line(line);
      walk_hit_read(line, decide, t);
      latency = t.t_first - t.t_addr;
      walked = -1;
      writes = 0;
      for (int set = first; set <= last; set++) begin
        longint committed;
        if (walk_hit_take.exists(pass * NSETS + set) && walk_hit_take[pass*NSETS+set] <= t.t_addr)
          walked = set;
        committed = walk_hit_commit_of(pass, set);
        if (committed >= t.t_addr && committed <= t.t_first) writes++;
      end
      met += writes;
      walk_hit_tally(stats, label, pass, read_set, int'(t.t_addr - take), latency,
                     WALK_WRITE_ERRORS);
      tb_note($sformatf(
              "%s, pass %0d set %0d: offset %0d latency %0d cycles; AR %0d, first R %0d; last walk step taken before AR set %0d, %0d walk commits of the run in between",
              label,
              pass,
              read_set,
              t.t_addr - take,
              latency,
              t.t_addr,
              t.t_first,
              walked,
              writes
              ));
      n++;
      decide = cycle + 1 + (n * 7) % 13;
    end
  endtask

  function automatic void walk_write_report(string label, walk_hit_stats_t stats);
    tb_note($sformatf(
            "%s: %0d reads, worst %0d cycles (set %0d, offset %0d), %0d over %0d cycles, %0d more ahead of their walk step",
            label,
            stats.reads,
            stats.worst,
            stats.worst_set,
            stats.worst_offset,
            stats.late,
            WALK_HIT_TARGET,
            stats.ahead
            ));
    if (stats.late > 0)
      tb_error($sformatf(
               "%s: %0d of %0d read hits took over %0d cycles, worst %0d in set %0d at offset %0d",
               label,
               stats.late,
               stats.reads,
               WALK_HIT_TARGET,
               stats.worst,
               stats.worst_set,
               stats.worst_offset
               ));
  endfunction

  task automatic test_walk_write_hit_latency();
    la_t own_lines[$];
    la_t idle_lines[$];
    la_t run_lines[$];
    la_t far_lines[$];
    int own_sets[$];
    int plant_ways[$];
    longint spacing[WALK_HIT_OFFSETS];
    longint to_ar;
    longint to_t0;
    longint base_count[6];
    longint count;
    longint worst;
    walk_hit_stats_t own;
    walk_hit_stats_t restamp_run;
    walk_hit_stats_t rewrite_run;
    err_log_t log;
    logic [31:0] irq_status;
    int restamp_met;
    int rewrite_met;
    int restamped;
    int planted;
    int own_planted;
    int first_set;
    int first_way;
    int run_sets;
    int rounds;
    int run_passes;
    int error_passes;
    int idle_part;
    int pass;
    bit rewrite;
    wait_init();
    rewrite = knob("rewrite", 0) != 0;
    if (!HAS_DECAY && !rewrite) begin
      tb_error("walk steps restamp only where lines have stamps, run with +rewrite=1");
      return;
    end
    rounds = knob("rounds", 2);
    run_sets = knob("run_sets", 256);
    run_passes = knob("run_passes", 4);
    error_passes = knob("error_passes", 3);
    if (run_sets > WALK_WRITE_RUN_MAX) run_sets = WALK_WRITE_RUN_MAX;
    set_latency(10, 10);
    idle_part = HAS_DECAY ? 1 : 0;
    if (HAS_DECAY) begin
      slc_part_cfg(1, 16'h00FF, 12, 1);
      slc_commit();
    end

    // Resident lines
    for (int i = 0; i < WALK_HIT_OFFSETS; i++) begin
      own_sets.push_back(WALK_WRITE_OWN_FIRST + 64 * i);
      own_lines.push_back(make_line(WALK_HIT_SLICE, own_sets[i], 'h56));
      idle_lines.push_back(make_line(WALK_HIT_SLICE, own_sets[i], WALK_WRITE_IDLE_TAG));
    end
    for (int set = 0; set < run_sets; set++)
      run_lines.push_back(make_line(WALK_HIT_SLICE, set, WALK_WRITE_IDLE_TAG));
    for (int i = 0; i < WALK_WRITE_FAR_LINES; i++)
      far_lines.push_back(make_line(WALK_HIT_SLICE, WALK_WRITE_FAR_FIRST + i, 'h56));
    walk_write_load(idle_lines, idle_part);
    walk_write_load(run_lines, idle_part);
    walk_write_load(own_lines, 0);
    walk_write_load(far_lines, 0);
    wait_quiet();
    foreach (idle_lines[i]) plant_ways.push_back(model_way(idle_lines[i]));
    for (int kind = 0; kind < 6; kind++) slc_err_count(kind, base_count[kind]);
    slc_err_clear();
    walk_hit_log(WALK_HIT_SLICE);

    // Idle lines dead
    if (HAS_DECAY) begin
      int dead;
      int passes_waited;
      passes_waited = 0;
      do begin
        walk_hit_next_pass(pass);
        passes_waited++;
        dead = 0;
        foreach (idle_lines[i]) if (model_line_dead(idle_lines[i])) dead++;
        foreach (run_lines[i]) if (model_line_dead(run_lines[i])) dead++;
      end while (passes_waited < 10 &&
                 (passes_waited < 6 || dead < idle_lines.size() + run_lines.size()));
      tb_note($sformatf(
              "%0d of %0d idle lines of partition 1 dead after %0d walker passes",
              dead,
              idle_lines.size() + run_lines.size(),
              passes_waited
              ));
      if (dead != idle_lines.size() + run_lines.size())
        tb_error("idle lines of partition 1 still live after ten walker passes");
      last_progress = cycle;
    end

    // Own set
    walk_hit_calibrate(own_lines, own_sets, spacing, to_ar, to_t0, pass);
    if (!rewrite) plant_ways.delete();
    else begin
      first_set = own_sets[0];
      first_way = plant_ways[0];
    end
    walk_hit_timed("own set", own_lines, own_sets, plant_ways, spacing, to_ar, to_t0, rounds,
                   WALK_WRITE_ERRORS, pass, own, own_planted);
    planted = own_planted;

    // Restamp run
    restamp_run = '{worst_offset: -1, worst_set: -1, default: 0};
    restamp_met = 0;
    restamped = 0;
    if (!rewrite) begin
      for (int round = 0; round < run_passes; round++) begin
        longint restamps_before;
        walk_hit_next_pass(pass);
        restamps_before = restamps;
        walk_write_run("restamp run", far_lines, 0, run_sets - 1, pass, (round * 5) % 17,
                       restamp_run, restamp_met);
        wait_cycles(2);
        restamped += int'(restamps - restamps_before);
        if (restamps - restamps_before != run_sets)
          tb_error($sformatf(
                   "pass %0d restamped %0d lines in sets 0 to %0d, expected one in every set",
                   pass,
                   restamps - restamps_before,
                   run_sets - 1
                   ));
      end
    end

    // Rewrite run. Errors are planted once the walker has passed the run.
    rewrite_run = '{worst_offset: -1, worst_set: -1, default: 0};
    rewrite_met = 0;
    for (int round = 0; round < (rewrite ? error_passes : 0); round++) begin
      while (walk_hit_commit_of(walk_hit_pass, run_sets - 1) < 0) @(posedge clk);
      foreach (run_lines[i]) begin
        if (planted == 0) begin
          first_set = i;
          first_way = model_way(run_lines[i]);
        end
        plant_tag_error(WALK_HIT_SLICE, i, model_way(run_lines[i]), 1);
        planted++;
      end
      walk_hit_next_pass(pass);
      walk_write_run("rewrite run", far_lines, 0, run_sets - 1, pass, (round * 5 + 3) % 17,
                     rewrite_run, rewrite_met);
    end
    walk_hit_stop = 1;
    wait_cycles(10);

    // Results
    walk_write_report("own set", own);
    if (rewrite) walk_write_report("rewrite run", rewrite_run);
    else walk_write_report("restamp run", restamp_run);
    tb_note($sformatf(
            "walk steps that wrote their sets: %0d restamps in the restamp run, %0d commits of the run during its reads; %0d tag errors planted, %0d in the own sets, %0d commits of the rewrite run during its reads",
            restamped,
            restamp_met,
            planted,
            own_planted,
            rewrite_met
            ));
    worst = own.worst;
    if (restamp_run.worst > worst) worst = restamp_run.worst;
    if (rewrite_run.worst > worst) worst = rewrite_run.worst;
    figure(rewrite ? "read_hit_latency_walk_rewrite" : "read_hit_latency_walk_write", $sformatf(
           "%0d", worst), "cycles", $sformatf("<= %0d", WALK_HIT_TARGET));
    if (!rewrite && restamp_met == 0) tb_error("no walk step restamped a set during a read");
    if (rewrite && rewrite_met == 0) tb_error("no walk step rewrote a set during a read");

    // Every planted error found once, by its walk step
    for (int kind = 0; kind < 6; kind++) begin
      longint expected;
      slc_err_count(kind, count);
      expected = (kind == COUNT_TAG_CE) ? longint'(planted) : 0;
      if (count - base_count[kind] != expected)
        tb_error($sformatf(
                 "ERR_COUNT%0d moved by %0d, expected %0d", kind, count - base_count[kind], expected
                 ));
    end
    slc_err_log(log);
    if (planted > 0) begin
      expect_log(log, 1, WALK_HIT_SLICE, first_set, first_way, '0, 0, "first planted tag error");
      if (log.lost != longint'(planted - 1) || log.overflow != (planted > 1))
        tb_error($sformatf(
                 "log overflow %0d lost %0d, expected %0d and %0d",
                 log.overflow,
                 log.lost,
                 planted > 1,
                 planted - 1
                 ));
      slc_irq_status(irq_status);
      if (!irq_status[IRQ_TAG_CE]) tb_error("IRQ_STATUS.TAG_CE clear after planted tag errors");
    end
    slc_irq_clear(32'h1 << IRQ_TAG_CE);
    slc_err_clear();
    set_latency(20, 40);
    check_counters();
  endtask

  // READ HITS WHILE WALK STEPS SCRUB
  // With WALK_CFG.SCRUB_EN set, walk step s of pass n scrubs way (n >> k) mod 16
  // of set s when s mod 2^k = n mod 2^k (k = SCRUB_SHIFT), if that way holds a
  // line. Every way of sets 0 to 319 and 1000 to 1014 of slice 0 is filled, so
  // that every due scrub is queued. Each phase sets a SCRUB_SHIFT and reads
  // lines of nine scrubbed sets, timed as in top_walk_hit_latency, half of them
  // in the way that the walk step scrubs (own set). It then reads lines of sets
  // 1000 to 1014 and one line of slice 1, one at a time, each placed 0 to 8
  // cycles behind a scrubbing walk step of sets 16 to 255 (scrub run). Every
  // read must give its first R beat within 16 cycles.
  localparam int WALK_SCRUB_SETS = 320;  // filled sets from 0, timed sets up to 303
  localparam int WALK_SCRUB_SET_STEP = 32;
  localparam int WALK_SCRUB_RUN_LAST = 255;
  localparam int WALK_SCRUB_RUN_STEP = 24;
  localparam int WALK_SCRUB_FAR_FIRST = 1000;
  localparam int WALK_SCRUB_FAR_SETS = 15;
  localparam int WALK_SCRUB_ERRORS = 2;  // late reads reported one by one, per part
  localparam longint WALK_SCRUB_TAG = 'h100;

  longint walk_scrub_base;  // pass number after reset less walk_hit_pass
  int walk_scrub_at[longint];  // scrub commits of the logged slice, set * NWAYS + way

  // Scrubs are keyed by their commit cycle, as walk_hit_commit gives it
  task automatic walk_scrub_log(int slice);
    walk_scrub_at.delete();
    fork
      while (!walk_hit_stop) begin
        @(posedge clk);
        if (trace[slice].valid && trace[slice].op == OP_WALK && trace[slice].scrub)
          walk_scrub_at[cycle-1] = int'(trace[slice].set) * NWAYS + int'(trace[slice].way);
      end
    join_none
  endtask

  // Scrubbed way of the walk step of set that committed in cycle committed, -1 if none
  function automatic int walk_scrub_way(longint committed, int set);
    if (committed < 0 || !walk_scrub_at.exists(committed)) return -1;
    if (walk_scrub_at[committed] / NWAYS != set) return -1;
    return walk_scrub_at[committed] % NWAYS;
  endfunction

  function automatic int walk_scrubs_between(longint first, longint last);
    int count;
    count = 0;
    for (longint c = first; c <= last; c++) if (walk_scrub_at.exists(c)) count++;
    return count;
  endfunction

  function automatic bit walk_scrub_due(longint n, int set, int shift);
    return (longint'(set) % (longint'(1) << shift)) == (n % (longint'(1) << shift));
  endfunction

  function automatic int walk_scrub_set(longint n, int i);
    return WALK_SCRUB_SET_STEP * (i + 1) + int'(n % 16);
  endfunction

  function automatic la_t walk_scrub_line(int set, int way);
    set_state s;
    s = get_set(WALK_HIT_SLICE, set);
    if (!s.valid[way]) tb_error($sformatf("way %0d of set %0d holds no line", way, set));
    return s.line[way];
  endfunction

  task automatic walk_scrub_commit(int pass, int set, output longint committed);
    while (walk_hit_commit_of(pass, set) < 0 && walk_hit_pass == pass) @(posedge clk);
    committed = walk_hit_commit_of(pass, set);
  endtask

  // Timed passes over the scrubbed sets of each pass. A read is counted as
  // reached in the scrubbed way or in another way when its T0 comes 0 to 8
  // cycles after the walk step of its set is taken and that step scrubbed.
  task automatic walk_scrub_timed(string label, int shift, longint spacing[WALK_HIT_OFFSETS],
                                  longint to_ar, longint to_t0, int rounds, inout int pass,
                                  output walk_hit_stats_t stats);
    int reached[2][WALK_HIT_OFFSETS];
    foreach (reached[kind, k]) reached[kind][k] = 0;
    stats = '{worst_offset: -1, worst_set: -1, default: 0};
    for (int round = 0; round < rounds + 4; round++) begin
      int missing[$];
      longint n;
      int scrub_way;
      foreach (reached[kind, k])
      if (reached[kind][k] == 0) missing.push_back(kind * WALK_HIT_OFFSETS + k);
      if (round >= rounds && missing.size() == 0) break;
      if (round > 0) walk_hit_next_pass(pass);
      n = walk_scrub_base + pass;
      scrub_way = int'((n >> shift) % NWAYS);
      for (int i = 0; i < WALK_HIT_OFFSETS; i++) begin
        axi_txn t;
        la_t line;
        longint lead;
        longint take;
        longint decide;
        longint latency;
        longint committed;
        int set;
        int way;
        int choice;
        int aim;
        int offset;
        int scrubbed;
        choice = (i + round * WALK_HIT_OFFSETS) % (2 * WALK_HIT_OFFSETS);
        if (round >= rounds) choice = missing[i%missing.size()];
        aim = choice % WALK_HIT_OFFSETS;
        set = walk_scrub_set(n, i);
        way = (choice < WALK_HIT_OFFSETS) ? scrub_way : (scrub_way + 1 + i) % NWAYS;
        line = walk_scrub_line(set, way);
        walk_hit_wait_take(pass, set - WALK_HIT_LEAD, lead);
        if (lead < 0) begin
          tb_error($sformatf("pass %0d has no walk step of set %0d", n, set - WALK_HIT_LEAD));
          continue;
        end
        decide = lead + spacing[i] + aim - to_t0 - to_ar;
        walk_hit_read(line, decide, t);
        walk_hit_wait_take(pass, set, take);
        walk_scrub_commit(pass, set, committed);
        scrubbed = walk_scrub_way(committed, set);
        offset = int'(t.t_addr + to_t0 - take);
        latency = t.t_first - t.t_addr;
        if (take >= 0 && scrubbed >= 0 && offset >= 0 && offset < WALK_HIT_OFFSETS)
          reached[scrubbed!=way][offset]++;
        walk_hit_tally(stats, label, int'(n), set, offset, latency, WALK_SCRUB_ERRORS);
        tb_note($sformatf(
                "%s, pass %0d set %0d way %0d: offset %0d (aimed %0d) latency %0d cycles; walk step taken %0d, committed %0d, scrubbed way %0d; AR %0d, commit %0d, first R %0d",
                label,
                n,
                set,
                way,
                offset,
                aim,
                latency,
                take,
                committed,
                scrubbed,
                t.t_addr,
                t.ops[0].commit_cycle - 1,
                t.t_first
                ));
      end
    end

    foreach (reached[kind, k]) begin
      string where;
      where = (kind == 0) ? "the scrubbed way" : "another way";
      tb_note($sformatf(
              "%s: offset %0d after a scrubbing walk step, %s: %0d reads",
              label,
              k,
              where,
              reached[kind][k]
              ));
      if (reached[kind][k] == 0)
        tb_error($sformatf(
                 "%s: no read of %s reached T0 %0d cycles after the scrubbing walk step of its set",
                 label,
                 where,
                 k
                 ));
    end
  endtask

  // Reads one at a time, each placed from the take of the walk step
  // WALK_HIT_LEAD sets before a scrubbing one of the run, until the walker
  // leaves the run. Scrub commits between a read's AR and its first R are
  // counted in met.
  task automatic walk_scrub_run(
    string label, la_t lines[$], int shift, int pass, longint spacing, longint to_ar, longint to_t0,
    inout int count, ref walk_hit_stats_t stats, ref int reached[WALK_HIT_OFFSETS], ref int met);
    longint n;
    int target;
    n = walk_scrub_base + pass;
    target = WALK_HIT_LEAD;
    forever begin
      axi_txn t;
      la_t line;
      longint lead;
      longint take;
      longint decide;
      longint latency;
      longint committed;
      int aim;
      int offset;
      int scrubbed;
      int scrubs;
      int read_slice;
      int read_set;
      while (target <= WALK_SCRUB_RUN_LAST && !walk_scrub_due(n, target, shift)) target++;
      if (target > WALK_SCRUB_RUN_LAST) break;
      walk_hit_wait_take(pass, target - WALK_HIT_LEAD, lead);
      if (lead < 0) begin
        tb_error($sformatf("pass %0d has no walk step of set %0d", n, target - WALK_HIT_LEAD));
        break;
      end
      aim = count % WALK_HIT_OFFSETS;
      decide = lead + spacing + aim - to_t0 - to_ar;
      if (decide <= cycle) begin
        target++;
        continue;
      end
      line = lines[count%lines.size()];
      read_slice = slice_of(line);
      read_set = set_of_line(line);
      walk_hit_read(line, decide, t);
      walk_hit_wait_take(pass, target, take);
      walk_scrub_commit(pass, target, committed);
      scrubbed = walk_scrub_way(committed, target);
      offset = int'(t.t_addr + to_t0 - take);
      latency = t.t_first - t.t_addr;
      scrubs = walk_scrubs_between(t.t_addr, t.t_first);
      met += scrubs;
      if (read_slice == WALK_HIT_SLICE && take >= 0 && scrubbed >= 0 && offset >= 0 &&
          offset < WALK_HIT_OFFSETS)
        reached[offset]++;
      walk_hit_tally(stats, label, int'(n), read_set, offset, latency, WALK_SCRUB_ERRORS);
      tb_note($sformatf(
              "%s, pass %0d: slice %0d set %0d, offset %0d (aimed %0d) after the walk step of set %0d (scrubbed way %0d), latency %0d cycles; AR %0d, first R %0d, %0d scrub commits in between",
              label,
              n,
              read_slice,
              read_set,
              offset,
              aim,
              target,
              scrubbed,
              latency,
              t.t_addr,
              t.t_first,
              scrubs
              ));
      count++;
      target += WALK_SCRUB_RUN_STEP;
    end
  endtask

  // Summary of one phase, worst read of both parts
  function automatic void walk_scrub_report(string label, walk_hit_stats_t own,
                                            walk_hit_stats_t run);
    walk_hit_stats_t worst;
    worst = (run.worst > own.worst) ? run : own;
    tb_note($sformatf(
            "%s, own set: %0d reads, worst %0d cycles (set %0d, offset %0d), %0d over %0d cycles",
            label,
            own.reads,
            own.worst,
            own.worst_set,
            own.worst_offset,
            own.late,
            WALK_HIT_TARGET
            ));
    tb_note($sformatf(
            "%s, scrub run: %0d reads, worst %0d cycles (set %0d, offset %0d), %0d over %0d cycles",
            label,
            run.reads,
            run.worst,
            run.worst_set,
            run.worst_offset,
            run.late,
            WALK_HIT_TARGET
            ));
    tb_note($sformatf(
            "%s: worst %0d cycles at offset %0d, %0d of %0d reads over %0d cycles",
            label,
            worst.worst,
            worst.worst_offset,
            own.late + run.late,
            own.reads + run.reads,
            WALK_HIT_TARGET
            ));
  endfunction

  // Reads of both parts under one SCRUB_SHIFT
  task automatic walk_scrub_phase(int shift, la_t far_lines[$], int rounds, int run_passes,
                                  output walk_hit_stats_t own, output walk_hit_stats_t run);
    la_t lines[$];
    int sets[$];
    longint spacing[WALK_HIT_OFFSETS];
    longint to_ar;
    longint to_t0;
    longint n;
    longint scrubs_before;
    int run_reached[WALK_HIT_OFFSETS];
    string label;
    int pass;
    int calibrated;
    int count;
    int met;

    // WALK_CFG between two passes
    while (walk_hit_commit_of(walk_hit_pass, NSETS - 1) < 0) @(posedge clk);
    slc_walk_cfg(1, shift);
    scrubs_before = scrubs_queued[WALK_HIT_SLICE];

    // Own set
    label = $sformatf("SCRUB_SHIFT %0d, own set", shift);
    pass = walk_hit_pass + 2;
    n = walk_scrub_base + pass;
    for (int i = 0; i < WALK_HIT_OFFSETS; i++) begin
      sets.push_back(walk_scrub_set(n, i));
      lines.push_back(walk_scrub_line(sets[i], int'((n >> shift) % NWAYS)));
    end
    walk_hit_calibrate(lines, sets, spacing, to_ar, to_t0, calibrated);
    if (calibrated != pass)
      tb_error($sformatf(
               "timed reads start in pass %0d, expected %0d", walk_scrub_base + calibrated, n));
    walk_scrub_timed(label, shift, spacing, to_ar, to_t0, rounds, calibrated, own);

    // Scrub run
    label = $sformatf("SCRUB_SHIFT %0d, scrub run", shift);
    run = '{worst_offset: -1, worst_set: -1, default: 0};
    foreach (run_reached[k]) run_reached[k] = 0;
    count = 0;
    met = 0;
    for (int round = 0; round < run_passes + 2; round++) begin
      int missing;
      missing = 0;
      foreach (run_reached[k]) if (run_reached[k] == 0) missing++;
      if (round >= run_passes && missing == 0) break;
      walk_hit_next_pass(pass);
      walk_scrub_run(label, far_lines, shift, pass, spacing[0], to_ar, to_t0, count, run,
                     run_reached, met);
    end
    foreach (run_reached[k]) begin
      tb_note($sformatf(
              "%s: offset %0d after a scrubbing walk step: %0d reads of slice %0d",
              label,
              k,
              run_reached[k],
              WALK_HIT_SLICE
              ));
      if (run_reached[k] == 0)
        tb_error($sformatf("%s: no read reached T0 %0d cycles after a scrubbing walk step", label, k
                 ));
    end

    // Results
    tb_note($sformatf(
            "SCRUB_SHIFT %0d: %0d scrubs queued in slice %0d, %0d scrub commits between the AR and first R of the run's reads",
            shift,
            scrubs_queued[WALK_HIT_SLICE] - scrubs_before,
            WALK_HIT_SLICE,
            met
            ));
    if (scrubs_queued[WALK_HIT_SLICE] == scrubs_before)
      tb_error($sformatf(
               "SCRUB_SHIFT %0d: no walk step of slice %0d scrubbed", shift, WALK_HIT_SLICE));
    if (met == 0)
      tb_error($sformatf("SCRUB_SHIFT %0d: no scrub committed during a read of the run", shift));
    walk_scrub_report($sformatf("SCRUB_SHIFT %0d", shift), own, run);
    if (own.late + run.late > 0)
      tb_error($sformatf(
               "SCRUB_SHIFT %0d: %0d of %0d read hits took over %0d cycles, worst %0d",
               shift,
               own.late + run.late,
               own.reads + run.reads,
               WALK_HIT_TARGET,
               (run.worst > own.worst) ? run.worst : own.worst
               ));
  endtask

  task automatic test_walk_scrub_hit_latency();
    la_t fill_lines[$];
    la_t far_lines[$];
    la_t control[$];
    walk_hit_stats_t own[2];
    walk_hit_stats_t run[2];
    longint base_count[2];
    longint count;
    longint worst;
    int shifts[2];
    int rounds;
    int run_passes;
    int pass;
    wait_init();
    rounds = knob("rounds", 2);
    run_passes = knob("run_passes", 4);
    shifts = '{0, 4};
    set_latency(10, 10);

    // Resident lines, sets taken in turn
    for (int way = 0; way < NWAYS; way++) begin
      for (int set = 0; set < WALK_SCRUB_SETS; set++)
      fill_lines.push_back(make_line(WALK_HIT_SLICE, set, WALK_SCRUB_TAG + way));
      for (int i = 0; i < WALK_SCRUB_FAR_SETS; i++)
      fill_lines.push_back(make_line(WALK_HIT_SLICE, WALK_SCRUB_FAR_FIRST + i, WALK_SCRUB_TAG + way
                           ));
    end
    for (int i = 0; i < WALK_SCRUB_FAR_SETS; i++)
      far_lines.push_back(
        make_line(WALK_HIT_SLICE, WALK_SCRUB_FAR_FIRST + i, WALK_SCRUB_TAG + (7 * i) % NWAYS));
    control.push_back(make_line(1, WALK_SCRUB_FAR_FIRST, WALK_SCRUB_TAG));
    far_lines.push_back(control[0]);
    walk_write_load(fill_lines, 0);
    walk_write_load(control, 0);
    wait_quiet();
    for (int set = 0; set < WALK_SCRUB_SETS; set++) begin
      set_state s;
      int ways;
      s = get_set(WALK_HIT_SLICE, set);
      ways = 0;
      foreach (s.valid[way]) ways += s.valid[way];
      if (ways != NWAYS)
        tb_error($sformatf(
                 "set %0d of slice %0d holds %0d lines after the fill", set, WALK_HIT_SLICE, ways));
    end
    slc_err_count(COUNT_DATA_CE, base_count[0]);
    slc_err_count(COUNT_DATA_UE, base_count[1]);

    // Pass numbers as the walker counts them
    walk_hit_log(WALK_HIT_SLICE);
    walk_scrub_log(WALK_HIT_SLICE);
    walk_hit_next_pass(pass);
    while (walk_hit_commit_of(pass, 0) < 0) @(posedge clk);
    @(posedge clk);
    walk_scrub_base = passes[WALK_HIT_SLICE] - 1 - pass;

    foreach (shifts[i]) walk_scrub_phase(shifts[i], far_lines, rounds, run_passes, own[i], run[i]);
    walk_hit_stop = 1;
    wait_cycles(10);
    slc_walk_cfg(0, 0);

    // Results
    worst = 0;
    foreach (shifts[i]) begin
      walk_scrub_report($sformatf("SCRUB_SHIFT %0d", shifts[i]), own[i], run[i]);
      if (own[i].worst > worst) worst = own[i].worst;
      if (run[i].worst > worst) worst = run[i].worst;
    end
    figure("read_hit_latency_walk_scrub", $sformatf("%0d", worst), "cycles", $sformatf(
           "<= %0d", WALK_HIT_TARGET));

    // Scrubs of clean lines find nothing
    slc_err_count(COUNT_DATA_CE, count);
    if (count != base_count[0])
      tb_error($sformatf("ERR_COUNT%0d moved by %0d", COUNT_DATA_CE, count - base_count[0]));
    slc_err_count(COUNT_DATA_UE, count);
    if (count != base_count[1])
      tb_error($sformatf("ERR_COUNT%0d moved by %0d", COUNT_DATA_UE, count - base_count[1]));
    set_latency(20, 40);
    check_counters();
  endtask

  `TB_TEST(write_bandwidth)
  `TB_TEST(writeback_bandwidth)
  `TB_TEST(forward_bandwidth)
  `TB_TEST(fill_bandwidth)
  `TB_TEST(walk_hit_latency)
  `TB_TEST(walk_write_hit_latency)
  `TB_TEST(walk_scrub_hit_latency)
