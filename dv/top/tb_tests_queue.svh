  // READ QUEUE TESTS
  localparam string QUEUE_TEST_NAMES = "read_queue_id_order read_queue_same_slice read_queue_full read_queue_rw_line read_queue_reset read_queue_random";

  bit queue_stop;
  int hot_slice = -1;
  int random_ports;

  class txn_list;
    axi_txn q[$];
  endclass

  task automatic wait_list(txn_list list);
    foreach (list.q[i]) wait_txn(list.q[i]);
  endtask

  // LINES
  // One line per set, so that no two of them meet in the same-set hold
  function automatic void spread_lines(int slice, int first_set, int count, int tag,
                                       ref la_t lines[$]);
    for (int i = 0; i < count; i++)
    lines.push_back(make_line(slice, (first_set + i) % NSETS, longint'(tag)));
  endfunction

  task automatic make_resident(la_t lines[$]);
    foreach (lines[i]) submit(line_read(i % NPORTS, 0, lines[i], 0));
    wait_quiet();
  endtask

  // BACKGROUND READS
  task automatic flood_reads(int port, int id, la_t lines[$]);
    workers++;
    fork
      begin
        axi_txn open_list[$];
        while (!queue_stop) begin
          axi_txn t;
          if (open_count(open_list) >= 8) begin
            @(posedge clk);
            continue;
          end
          t = line_read(port, id, lines[urange(0, lines.size()-1)], 0);
          submit(t);
          open_list.push_back(t);
        end
        wait_all(open_list);
        workers--;
      end
    join_none
  endtask

  task automatic start_floods(la_t lines[$], int first_port);
    queue_stop = 0;
    for (int port = first_port; port < NPORTS; port++) flood_reads(port, 40 + port, lines);
  endtask

  task automatic stop_floods();
    queue_stop = 1;
    wait_workers();
  endtask

  // ARREADY WATCH
  bit ar_watch;
  longint ar_wait_run[NPORTS];
  longint ar_wait_longest[NPORTS];
  longint ar_wait_total[NPORTS];

  always @(posedge clk) begin
    if (ar_watch) begin
      for (int port = 0; port < NPORTS; port++) begin
        if (s_arvalid[port] && !s_arready[port]) begin
          ar_wait_run[port]++;
          ar_wait_total[port]++;
          if (ar_wait_run[port] > ar_wait_longest[port]) ar_wait_longest[port] = ar_wait_run[port];
        end else begin
          ar_wait_run[port] = 0;
        end
      end
    end
  end

  task automatic ar_watch_start();
    for (int port = 0; port < NPORTS; port++) begin
      ar_wait_run[port] = 0;
      ar_wait_longest[port] = 0;
      ar_wait_total[port] = 0;
    end
    ar_watch = 1;
  endtask

  function automatic bit all_ports_held(int cycles);
    for (int port = 0; port < NPORTS; port++) if (ar_wait_run[port] < cycles) return 0;
    return 1;
  endfunction

  // READ CHECKS
  function automatic void expect_outcome(axi_txn t, outcome_e outcome, string what);
    foreach (t.ops[i]) begin
      if (t.ops[i].outcome != int'(outcome))
        tb_error($sformatf(
                 "%s: line %09h gave %0d, the stimulus needs %s",
                 what,
                 t.ops[i].line,
                 t.ops[i].outcome,
                 outcome.name()
                 ));
    end
  endfunction

  // Every read came back whole and exactly once
  function automatic void check_complete(axi_txn list[$], string what);
    foreach (list[i]) begin
      axi_txn t = list[i];
      if (!t.done || t.aborted)
        tb_error($sformatf(
                 "%s: port %0d id %0d addr %010h never completed", what, t.port, t.id, t.addr));
      else if (!t.write && t.rdata.size() != t.beats())
        tb_error($sformatf(
                 "%s: port %0d id %0d addr %010h got %0d R beats for %0d",
                 what,
                 t.port,
                 t.id,
                 t.addr,
                 t.rdata.size(),
                 t.beats()
                 ));
    end
  endfunction

  // Reads of one port and ID return in AR order, one burst after the other
  function automatic void check_id_order(axi_txn list[$], string what);
    foreach (list[i]) begin
      foreach (list[j]) begin
        if (j <= i || list[i].write || list[j].write) continue;
        if (list[i].port != list[j].port || list[i].id != list[j].id) continue;
        if (list[j].t_addr < list[i].t_addr) continue;
        if (list[j].t_first <= list[i].t_done)
          tb_error($sformatf(
                   "%s: port %0d id %0d read of %010h began at %0d, before the older read of %010h ended at %0d",
                   what,
                   list[j].port,
                   list[j].id,
                   list[j].addr,
                   list[j].t_first,
                   list[i].addr,
                   list[i].t_done
                   ));
      end
    end
  endfunction

  // First cycle in which the data of a read op was inside the block
  function automatic longint data_cycle(line_op op);
    if (op.mshr != null && op.mshr.fill_cycle > op.commit_cycle) return op.mshr.fill_cycle;
    return op.commit_cycle;
  endfunction

  // Pairs of one port and ID in which the younger read had its data first
  function automatic int overtakes(axi_txn list[$]);
    int count;
    count = 0;
    foreach (list[i]) begin
      foreach (list[j]) begin
        if (j <= i || list[i].port != list[j].port || list[i].id != list[j].id) continue;
        if (list[i].write || list[j].write) continue;
        if (data_cycle(list[j].ops[0]) < data_cycle(list[i].ops[0])) count++;
      end
    end
    return count;
  endfunction

  // Pairs of one port with different IDs in which the younger read finished first
  function automatic int id_passes(axi_txn list[$]);
    int count;
    count = 0;
    foreach (list[i]) begin
      foreach (list[j]) begin
        if (i == j || list[i].port != list[j].port || list[i].id == list[j].id) continue;
        if (list[i].write || list[j].write) continue;
        if (list[j].t_addr > list[i].t_addr && list[j].t_done < list[i].t_done) count++;
      end
    end
    return count;
  endfunction

  // LINE VALUES
  // Bytes of one line that a read returned, and the mask of those it carried
  function automatic void read_bytes(axi_txn t, la_t line, output logic [511:0] data,
                                     output logic [63:0] mask);
    data = '0;
    mask = '0;
    for (int beat = 0; beat < t.rdata.size(); beat++) begin
      logic [39:0] addr;
      int lo;
      int hi;
      beat_span(t, beat, addr, lo, hi);
      if (addr[39:6] != line) continue;
      for (int lane = lo; lane <= hi; lane++) begin
        int offset;
        offset = int'((addr & ~40'(BUS_BYTES - 1)) % 64) + lane;
        data[8*offset+:8] = t.rdata[beat][8*lane+:8];
        mask[offset] = 1'b1;
      end
    end
  endfunction

  // A line with the strobed bytes of a write put over it
  function automatic line_val_t apply_write(line_val_t prior, axi_txn write);
    line_val_t written;
    written = prior;
    foreach (write.ops[i]) begin
      for (int b = 0; b < 64; b++)
      if (write.ops[i].strb[b]) written.data[8*b+:8] = write.ops[i].data[8*b+:8];
    end
    return written;
  endfunction

  localparam int SAW_OLD = 0;
  localparam int SAW_NEW = 1;
  localparam int SAW_EITHER = 2;
  localparam int SAW_MIX = 3;

  // Whether a read of the line returned the line as it was before a write or after it
  function automatic int which_value(axi_txn t, la_t line, line_val_t prior, line_val_t written);
    logic [511:0] data;
    logic [63:0] mask;
    bit is_old;
    bit is_new;
    read_bytes(t, line, data, mask);
    is_old = 1;
    is_new = 1;
    for (int b = 0; b < 64; b++) begin
      if (!mask[b]) continue;
      if (data[8*b+:8] !== prior.data[8*b+:8]) is_old = 0;
      if (data[8*b+:8] !== written.data[8*b+:8]) is_new = 0;
    end
    if (is_old && is_new) return SAW_EITHER;
    if (is_old) return SAW_OLD;
    if (is_new) return SAW_NEW;
    return SAW_MIX;
  endfunction

  // SAME-ID ORDER ACROSS SLICES
  task automatic test_read_queue_id_order();
    la_t fast[$];
    la_t contended[$];
    la_t flood[$];
    axi_txn reads[$];
    int slow;
    int passes;
    wait_init();
    slow = NSLICES - 1;
    spread_lines(0, 100, 48, 21, fast);
    spread_lines(slow, 200, 48, 21, contended);
    spread_lines(slow, 300, 24, 21, flood);
    make_resident(fast);
    make_resident(contended);
    make_resident(flood);

    // Misses at long memory latency between hits, one ID per port
    set_latency(200, 400);
    for (int i = 0; i < 32; i++) begin
      reads.push_back(line_read(0, 3, make_line(slow, 400 + i, 22), 0));
      reads.push_back(line_read(0, 3, fast[i], 0));
    end
    for (int i = 0; i < 16; i++) begin
      reads.push_back(sized_read(NPORTS - 1, 5, {make_line(slow, 440 + i, 22), 6'd32}, 32, 0));
      reads.push_back(sized_read(NPORTS - 1, 5, {fast[32+i], 6'd32}, 32, 0));
    end
    foreach (reads[i]) submit(reads[i]);
    wait_all(reads);
    foreach (reads[i])
      expect_outcome(reads[i], (reads[i].ops[0].slice == slow) ? OUT_RD_MISS : OUT_RD_HIT,
                     "misses between hits");
    check_complete(reads, "misses between hits");
    check_id_order(reads, "misses between hits");
    passes = overtakes(reads);
    tb_note($sformatf("misses between hits: %0d younger reads of one ID had data first", passes));
    if (passes == 0)
      tb_error("cover point not reached: no hit of one ID ready ahead of an older miss");

    // Hits into a slice that the other ports keep busy, between hits of another slice
    set_latency(20, 40);
    reads.delete();
    start_floods(flood, 1);
    for (int i = 0; i < 48; i++) begin
      reads.push_back(line_read(0, 4, contended[i], 0));
      reads.push_back(line_read(0, 4, fast[i], 0));
    end
    foreach (reads[i]) submit(reads[i]);
    wait_all(reads);
    stop_floods();
    foreach (reads[i]) expect_outcome(reads[i], OUT_RD_HIT, "busy slice");
    check_complete(reads, "busy slice");
    check_id_order(reads, "busy slice");
    passes = overtakes(reads);
    tb_note($sformatf("busy slice: %0d younger reads of one ID committed first", passes));
    if (passes == 0)
      tb_error("cover point not reached: no read of the busy slice committed after a younger one");

    // Four IDs over misses, busy hits and fast hits
    set_latency(100, 300);
    reads.delete();
    start_floods(flood, 1);
    for (int n = 0; n < 96; n++) begin
      int kind;
      la_t line;
      kind = urange(0, 2);
      if (kind == 0) line = make_line(slow, 500 + n, 23);
      else if (kind == 1) line = contended[urange(0, 47)];
      else line = fast[urange(0, 47)];
      reads.push_back(line_read(0, 8 + urange(0, 3), line, 0));
    end
    foreach (reads[i]) submit(reads[i]);
    wait_all(reads);
    stop_floods();
    check_complete(reads, "four IDs");
    check_id_order(reads, "four IDs");
    passes = id_passes(reads);
    tb_note($sformatf("four IDs: %0d reads finished ahead of an older read of another ID", passes));
    if (passes == 0)
      tb_error("cover point not reached: no read passed an older read of another ID");
    set_latency(20, 40);
    wait_quiet();
    check_counters();
  endtask

  // SAME-SLICE ORDER
  // Reads of one resident line with several IDs, each followed by a read of
  // another slice on its own ID, and a write of the line from another port.
  // The second pair of reads is sent gap cycles after the first.
  task automatic line_run(int port, la_t line, la_t other, int gap, txn_list run, txn_list others);
    for (int k = 0; k < 4; k++) begin
      axi_txn t;
      if (k == 2) wait_cycles(gap);
      case (k)
        0: t = line_read(port, 1, line, 0);
        1: t = make_read(port, 2, {line, 6'd8}, 0, 3, 1, 0, 0);
        2: t = line_read(port, 1, line, 0);
        default: t = sized_read(port, 3, {line, 6'd32}, 32, 0);
      endcase
      submit(t);
      run.q.push_back(t);
      t = line_read(port, 9, other, 0);
      submit(t);
      others.q.push_back(t);
    end
  endtask

  // Reads of one port to one line commit in AR order, and once one of them
  // has seen the write, every later one sees it as well.
  function automatic int check_line_run(axi_txn run[$], axi_txn write, line_val_t prior,
                                        string what);
    line_val_t written;
    la_t line;
    bit seen_new;
    int kinds;
    line = run[0].ops[0].line;
    written = apply_write(prior, write);
    seen_new = 0;
    kinds = 0;
    foreach (run[i]) begin
      int value;
      if (i > 0 && run[i].ops[0].commit_cycle <= run[i-1].ops[0].commit_cycle)
        tb_error($sformatf(
                 "%s: read of line %09h on id %0d committed at %0d, not after the older read on id %0d at %0d",
                 what,
                 line,
                 run[i].id,
                 run[i].ops[0].commit_cycle,
                 run[i-1].id,
                 run[i-1].ops[0].commit_cycle
                 ));
      value = which_value(run[i], line, prior, written);
      if (value == SAW_MIX)
        tb_error($sformatf(
                 "%s: read on id %0d of line %09h returned neither the old nor the written line",
                 what,
                 run[i].id,
                 line
                 ));
      if (value == SAW_OLD && seen_new)
        tb_error($sformatf(
                 "%s: read on id %0d of line %09h returned the old line after an older read saw the write",
                 what,
                 run[i].id,
                 line
                 ));
      if (value == SAW_NEW) seen_new = 1;
      if (value == SAW_OLD) kinds |= 1;
      if (value == SAW_NEW) kinds |= 2;
    end
    return kinds;
  endfunction

  task automatic test_read_queue_same_slice();
    la_t targets[$];
    la_t fast[$];
    la_t flood[$];
    axi_txn blockers[$];
    txn_list runs[4];
    txn_list others;
    axi_txn writes[4];
    line_val_t old_values[4];
    longint release_cycle;
    int writer;
    int shift;
    int split;
    int passed;
    int slice;
    wait_init();
    slice = 1 % NSLICES;
    writer = NPORTS - 1;
    spread_lines(slice, 100, 24, 51, targets);
    spread_lines((slice + 1) % NSLICES, 100, 32, 51, fast);
    spread_lines(slice, 200, 24, 51, flood);
    make_resident(targets);
    make_resident(fast);
    make_resident(flood);
    split = 0;

    // Runs behind heads that lose a slice the other ports keep busy
    others = new;
    start_floods(flood, 1);
    for (int round = 0; round < 16; round++) begin
      txn_list run;
      axi_txn write;
      line_val_t old_value;
      run = new;
      old_value = image_get(targets[round]);
      write = make_write(writer, 6, {targets[round], 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, 0, 0, 0, 1);
      // A write reaches T0 about 10 cycles later than a read sent with it and
      // waits behind the reads already queued for the line, so it is swept
      // from 22 cycles ahead of the reads to 9 behind them, 2 cycles a round.
      shift = 2 * round - 22 + urange(0, 1);
      fork
        begin
          wait_cycles(shift < 0 ? -shift : 0);
          line_run(0, targets[round], fast[round], 12, run, others);
        end
        begin
          wait_cycles(shift > 0 ? shift : 0);
          submit(write);
        end
      join
      wait_list(run);
      wait_txn(write);
      if (check_line_run(run.q, write, old_value, $sformatf("busy round %0d", round)) == 3) split++;
    end
    wait_list(others);
    stop_floods();
    check_complete(others.q, "busy rounds");

    // Runs behind a head that waits for a credit. The slice takes no new
    // request once its MSHRs hold fills and its replay entries are all parked.
    mem_hold_r = 1;
    for (int i = 0; i < 44; i++) begin
      axi_txn t;
      t = line_read(1 + i % (NPORTS - 1), 12, make_line(slice, 300 + i, 52), 0);
      submit(t);
      blockers.push_back(t);
    end
    wait_parked(slice, 12);
    wait_cycles(200);
    for (int i = 0; i < 8; i++) begin
      axi_txn t;
      t = line_read(0, 13, make_line(slice, 360 + i, 52), 0);
      submit(t);
      blockers.push_back(t);
    end
    wait_cycles(100);
    others = new;
    for (int round = 0; round < 4; round++) begin
      runs[round] = new;
      old_values[round] = image_get(targets[16+round]);
      writes[round] = make_write(writer, 6, {targets[16+round], 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1,
                                 0, 0, 0, 1);
      line_run(0, targets[16+round], fast[16+round], 0, runs[round], others);
      if (round == 1) submit(writes[0]);
      if (round == 3) submit(writes[1]);
    end
    submit(writes[2]);
    submit(writes[3]);
    wait_cycles(400);
    release_cycle = cycle;
    passed = 0;
    foreach (others.q[i]) if (others.q[i].done) passed++;
    tb_note($sformatf(
            "blocked slice: %0d reads of another slice finished before the release", passed));
    if (passed == 0)
      tb_error("cover point not reached: no read of another slice passed the blocked head");
    for (int round = 0; round < 4; round++) begin
      foreach (runs[round].q[i]) begin
        if (runs[round].q[i].done)
          tb_error($sformatf(
                   "read of %010h finished while its slice took no request", runs[round].q[i].addr
                   ));
      end
    end
    mem_hold_r = 0;
    wait_all(blockers);
    wait_list(others);
    for (int round = 0; round < 4; round++) begin
      wait_list(runs[round]);
      wait_txn(writes[round]);
      if (check_line_run(
          runs[round].q, writes[round], old_values[round], $sformatf("blocked round %0d", round)
        ) == 3)
        split++;
    end
    check_complete(blockers, "blocked rounds");
    check_complete(others.q, "blocked rounds");
    tb_note($sformatf(
            "%0d rounds had the write land between reads of the line, released at %0d",
            split,
            release_cycle
            ));
    if (split == 0)
      tb_error(
        "cover point not reached: no write landed between two reads of one port to its line");
    wait_quiet();
    check_counters();
  endtask

  // FULL READ QUEUES
  task automatic test_read_queue_full();
    la_t others[$];
    axi_txn reads[$];
    longint release_cycle;
    longint reads_before;
    longint longest;
    longint start;
    int slice;
    wait_init();
    slice = 2 % NSLICES;
    spread_lines((slice + 1) % NSLICES, 100, 32, 61, others);
    make_resident(others);

    // Held fills. Each port keeps fewer reads open than it has return slots,
    // so only the read queue can hold ARREADY low.
    mem_hold_r = 1;
    ar_watch_start();
    reads_before = reads_committed;
    for (int i = 0; i < 44; i++) begin
      for (int port = 0; port < NPORTS; port++) begin
        axi_txn t;
        t = line_read(port, i % 4, make_line(slice, 100 + port * 44 + i, 62), 0);
        submit(t);
        reads.push_back(t);
      end
    end
    start = cycle;
    while (!all_ports_held(200) && cycle - start < 6000) @(posedge clk);
    for (int port = 0; port < NPORTS; port++) begin
      tb_note($sformatf(
              "port %0d: ARREADY low for %0d cycles against a waiting AR", port, ar_wait_run[port]
              ));
      if (ar_wait_run[port] < 200)
        tb_error($sformatf(
                 "port %0d was not held: ARREADY low for only %0d cycles with fills held",
                 port,
                 ar_wait_run[port]
                 ));
    end
    release_cycle = cycle;
    mem_hold_r = 0;
    wait_all(reads);
    longest = 0;
    foreach (reads[i]) begin
      if (reads[i].t_done - release_cycle > longest) longest = reads[i].t_done - release_cycle;
    end
    tb_note(
      $sformatf(
      "held fills: last of %0d reads finished %0d cycles after the release", reads.size(), longest
      ));
    check_complete(reads, "held fills");
    check_id_order(reads, "held fills");
    foreach (reads[i]) begin
      la_t line;
      line = reads[i].ops[0].line;
      if (mem_reads_of(line) != 1)
        tb_error($sformatf(
                 "line %09h read %0d times from memory, expected once", line, mem_reads_of(line)));
    end
    if (reads_committed - reads_before != reads.size())
      tb_error($sformatf(
               "%0d read commits for %0d read ops", reads_committed - reads_before, reads.size()));
    wait_quiet();

    // Slow fills with reads of another slice between, and RREADY gaps
    set_latency(400, 600);
    req_ready_gap = 30;
    ar_watch_start();
    reads.delete();
    for (int i = 0; i < 48; i++) begin
      for (int port = 0; port < NPORTS; port++) begin
        axi_txn t;
        if (i % 3 == 2) t = line_read(port, 5, others[urange(0, others.size()-1)], 0);
        else t = line_read(port, i % 4, make_line(slice, 500 + port * 48 + i, 63), 0);
        submit(t);
        reads.push_back(t);
      end
    end
    wait_all(reads);
    ar_watch = 0;
    req_ready_gap = 0;
    set_latency(20, 40);
    check_complete(reads, "slow fills");
    check_id_order(reads, "slow fills");
    for (int port = 0; port < NPORTS; port++) begin
      tb_note($sformatf(
              "slow fills: port %0d ARREADY low %0d cycles, longest run %0d",
              port,
              ar_wait_total[port],
              ar_wait_longest[port]
              ));
      if (ar_wait_total[port] == 0)
        tb_error($sformatf("port %0d never saw ARREADY low under slow fills", port));
    end
    if (id_passes(reads) == 0)
      tb_error("cover point not reached: no hit passed an older miss of another ID");
    wait_quiet();
    check_counters();
  endtask

  // READ AND WRITE TO ONE LINE
  // AR and AW are not ordered, so the read may return the line before or
  // after the write, but never part of each.
  task automatic test_read_queue_rw_line();
    la_t targets[$];
    la_t filler[$];
    la_t flood[$];
    axi_txn blockers[$];
    axi_txn held_reads[2];
    axi_txn held_writes[2];
    line_val_t held_old[2];
    longint start;
    int olds;
    int news;
    int news_behind;
    int slice;
    int blocked;
    wait_init();
    slice = 1 % NSLICES;
    blocked = (slice + 1) % NSLICES;
    spread_lines(slice, 100, 40, 71, targets);
    spread_lines(slice, 200, 16, 71, filler);
    spread_lines(slice, 300, 24, 71, flood);
    make_resident(targets);
    make_resident(filler);
    make_resident(flood);
    olds = 0;
    news = 0;
    news_behind = 0;
    start_floods(flood, 1);
    foreach (targets[i]) begin
      axi_txn fill[$];
      axi_txn read;
      axi_txn write;
      axi_txn check;
      line_val_t old_value;
      line_val_t new_value;
      la_t line;
      int value;
      line = targets[i];
      old_value = image_get(line);

      // Reads of the slice ahead of it in the same port
      for (int k = urange(0, 6); k > 0; k--) begin
        fill.push_back(line_read(0, 30, filler[urange(0, filler.size()-1)], 0));
        submit(fill[$]);
      end
      case (i % 3)
        0: read = line_read(0, 1, line, 0);
        1: read = sized_read(0, 1, {line, 6'd32}, 32, 0);
        default: read = make_read(0, 1, {line, 6'(8 * urange(0, 7))}, 0, 3, 1, 0, 0);
      endcase
      write = make_write(0, 2, {line, 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, 0, 0, 0, 1);
      fork
        begin
          wait_cycles(urange(0, 4));
          submit(read);
        end
        begin
          wait_cycles(urange(0, 8));
          submit(write);
        end
      join
      wait_txn(read);
      wait_txn(write);
      wait_all(fill);
      new_value = apply_write(old_value, write);
      value = which_value(read, line, old_value, new_value);
      if (value == SAW_MIX)
        tb_error($sformatf(
                 "line %09h: read of %010h returned neither the old line nor the written one",
                 line,
                 read.addr
                 ));
      if (value == SAW_OLD) olds++;
      if (value == SAW_NEW) news++;
      if (value == SAW_NEW && read.t_addr < write.t_addr) news_behind++;

      // Reads after B, from the same port and from another
      for (int k = 0; k < 2; k++) begin
        logic [511:0] data;
        logic [63:0] mask;
        check = line_read((k == 0) ? 0 : NPORTS - 1, 3, line, 0);
        run_txn(check);
        read_bytes(check, line, data, mask);
        for (int b = 0; b < 64; b++) begin
          if (data[8*b+:8] !== new_value.data[8*b+:8]) begin
            tb_error($sformatf(
                     "line %09h byte %0d read %02h on port %0d after B, the write %s gives %02h",
                     line,
                     b,
                     data[8*b+:8],
                     check.port,
                     write.ops[0].strb[b] ? "strobed" : "did not strobe, old value",
                     new_value.data[8*b+:8]
                     ));
            break;
          end
        end
      end
    end
    stop_floods();

    // Reads of two lines wait in port 0's queue behind two reads of a slice
    // that takes no request, while the writes of those lines go ahead and
    // are answered. The reads can reach their slice only after the release,
    // so they commit after the writes and must return the written lines.
    mem_hold_r = 1;
    for (int i = 0; i < 44; i++) begin
      blockers.push_back(line_read(1 + i % (NPORTS - 1), 12, make_line(blocked, 400 + i, 72), 0));
      submit(blockers[$]);
    end
    wait_parked(blocked, 12);
    wait_cycles(200);
    for (int i = 0; i < 10; i++) begin
      blockers.push_back(line_read(0, 13, make_line(blocked, 450 + i, 72), 0));
      submit(blockers[$]);
    end
    for (int i = 0; i < 2; i++) begin
      held_old[i] = image_get(targets[i]);
      held_reads[i] = line_read(0, 1, targets[i], 0);
      submit(held_reads[i]);
    end
    start = cycle;
    while (held_reads[1].t_addr < 0 && cycle - start < 1000) @(posedge clk);
    if (held_reads[1].t_addr < 0)
      tb_error("cover point not reached: the reads behind the blocked slice were never accepted");
    for (int i = 0; i < 2; i++) begin
      held_writes[i] = make_write(0, 2, {targets[i], 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, 0, 0, 0, 1);
      submit(held_writes[i]);
    end
    for (int i = 0; i < 2; i++) wait_txn(held_writes[i]);
    wait_cycles(100);
    for (int i = 0; i < 2; i++) begin
      if (held_reads[i].done)
        tb_error($sformatf(
                 "read of line %09h finished before the release, it was queued behind a blocked slice",
                 targets[i]
                 ));
    end
    mem_hold_r = 0;
    wait_all(blockers);
    for (int i = 0; i < 2; i++) begin
      int value;
      wait_txn(held_reads[i]);
      value = which_value(held_reads[i], targets[i], held_old[i],
                          apply_write(held_old[i], held_writes[i]));
      if (value != SAW_NEW)
        tb_error($sformatf(
                 "line %09h: read held in the queue until after B returned %s",
                 targets[i],
                 (value == SAW_OLD) ? "the old line" : "neither the old nor the written line"
                 ));
      else news_behind++;
    end
    check_complete(blockers, "blocked slice");

    tb_note($sformatf(
            "%0d racing reads saw the old line, %0d the written one, %0d of them with AR ahead of AW",
            olds,
            news,
            news_behind
            ));
    if (news_behind == 0)
      tb_error("cover point not reached: no read with its AR ahead of the AW returned the write");
    if (olds == 0) tb_error("cover point not reached: no racing read returned the old line");
    wait_quiet();
    check_counters();
  endtask

  // RESET WITH FULL QUEUES
  // Queue counts are reset but the entries are not, so nothing that was
  // queued before the reset may reach a slice after it.
  // Requesters, memory and block together, in the order of top_reset. The
  // model is cleared only once the block is in reset, because records of the
  // cycle in which the reset is asserted still reach it.
  task automatic reset_block();
    rst_n <= 0;
    in_reset = 1;
    wait_cycles(4);
    reset_model();
    mem_rd_busy.delete();
    mem_wr_busy.delete();
    wait_cycles(8);
    @(negedge clk);
    rst_n <= 1;
    in_reset = 0;
    last_progress = cycle;
  endtask

  task automatic test_read_queue_reset();
    axi_txn reads[$];
    longint start;
    int slice;
    wait_init();
    slice = 2 % NSLICES;
    mem_hold_r = 1;
    ar_watch_start();
    for (int i = 0; i < 44; i++) begin
      for (int port = 0; port < NPORTS; port++) begin
        reads.push_back(line_read(port, i % 4, make_line(slice, 100 + port * 44 + i, 81), 0));
        submit(reads[$]);
      end
    end
    start = cycle;
    while (!all_ports_held(100) && cycle - start < 6000) @(posedge clk);
    if (!all_ports_held(100))
      tb_error("cover point not reached: the read queues were not all full before the reset");
    ar_watch = 0;
    mem_hold_r = 0;
    reset_block();
    foreach (reads[i]) begin
      if (!reads[i].aborted)
        tb_error($sformatf(
                 "read of %010h on port %0d completed while its fill was held",
                 reads[i].addr,
                 reads[i].port
                 ));
    end
    wait_init();

    // The same lines on the same IDs, each after a line of another slice
    reads.delete();
    for (int i = 0; i < 24; i++) begin
      for (int port = 0; port < NPORTS; port++) begin
        la_t line;
        if (i % 2 == 0) line = make_line((slice + 1) % NSLICES, 600 + port * 24 + i, 81);
        else line = make_line(slice, 100 + port * 44 + i, 81);
        reads.push_back(line_read(port, i % 4, line, 0));
        submit(reads[$]);
      end
    end
    wait_all(reads);
    check_complete(reads, "after the reset");
    check_id_order(reads, "after the reset");
    wait_quiet();
    check_counters();
  endtask

  // RANDOM
  function automatic la_t pick_line(la_t base, int span);
    la_t line;
    line = base + la_t'(urange(0, span - 1));
    if (hot_slice >= 0 && chance(60))
      while (slice_of(line) != hot_slice) line = base + la_t'(urange(0, span - 1));
    return line;
  endfunction

  // Reads that cross lines, a few single-line and narrow ones, and some writes
  function automatic axi_txn queue_random_txn(int port, la_t line);
    int form;
    int size;
    int len;
    int offset;
    form = urange(0, 19);
    if (form < 10) begin
      size = urange(2, BUS_SIZE);
      len = urange(65, 320) >> size;
      if (len > 256) len = 256;
      offset = urange(16, 63);
      return make_read(port, urange(0, 3), {line, 6'(offset)}, len - 1, size, 1, 0, 0);
    end
    if (form < 14) begin
      len = 4 << urange(0, 2);
      offset = urange(0, 63) & ~(BUS_BYTES - 1);
      return make_read(port, urange(0, 3), {line, 6'(offset)}, len - 1, BUS_SIZE, 2, 0, 0);
    end
    if (form < 16) return line_read(port, urange(0, 3), line, 0);
    if (form < 18) begin
      size = urange(0, 3);
      offset = urange(0, 63) & ~((1 << size) - 1);
      return make_read(port, urange(0, 3), {line, 6'(offset)}, 0, size, 1, 0, 0);
    end
    offset = urange(0, 7) * 8;
    return make_write(port, 4 + urange(0, 1), {line, 6'(offset)}, urange(0, 3), 3, 1, 0, 0);
  endfunction

  task automatic queue_random_port(int port, int count, la_t base, int span, txn_list all);
    axi_txn open_list[$];
    for (int n = 0; n < count; n++) begin
      axi_txn t;
      while (open_count(open_list) >= 12) @(posedge clk);
      t = queue_random_txn(port, pick_line(base, span));
      submit(t);
      open_list.push_back(t);
      all.q.push_back(t);
      if (chance(20)) wait_cycles(urange(1, 8));
    end
    wait_all(open_list);
  endtask

  task automatic test_read_queue_random();
    txn_list all[NPORTS];
    la_t base;
    int span;
    int count;
    int crossing;
    wait_init();
    base = la_t'(34'h0004_0000);
    span = 3072;
    count = knob("count", 250);
    req_valid_gap = 30;
    req_ready_gap = 20;
    ready_hold_pct = 2;
    ready_hold_max = 40;
    mem_ready_gap = 10;
    mem_valid_gap = 10;
    set_latency(20, 300);
    ar_watch_start();
    for (int port = 0; port < NPORTS; port++) all[port] = new;

    // A slice that every port leans on for a while
    queue_stop = 0;
    workers++;
    fork
      begin
        while (!queue_stop) begin
          hot_slice = chance(60) ? urange(0, NSLICES - 1) : -1;
          wait_cycles(urange(300, 1500));
        end
        hot_slice = -1;
        workers--;
      end
    join_none
    random_ports = 0;
    for (int port = 0; port < NPORTS; port++) begin
      automatic int p = port;
      random_ports++;
      fork
        begin
          queue_random_port(p, count, base, span, all[p]);
          random_ports--;
        end
      join_none
    end
    while (random_ports > 0) @(posedge clk);
    queue_stop = 1;
    wait_workers();
    ar_watch = 0;
    set_backpressure(0);
    ready_hold_pct = 0;
    set_latency(20, 40);
    wait_quiet();
    crossing = 0;
    for (int port = 0; port < NPORTS; port++) begin
      check_complete(all[port].q, $sformatf("port %0d", port));
      check_id_order(all[port].q, $sformatf("port %0d", port));
      foreach (all[port].q[i]) begin
        axi_txn t = all[port].q[i];
        if (!t.write && t.ops.size() > 1 && t.ops[0].slice != t.ops[1].slice) crossing++;
      end
      tb_note($sformatf(
              "port %0d: ARREADY low %0d cycles against a waiting AR, longest run %0d",
              port,
              ar_wait_total[port],
              ar_wait_longest[port]
              ));
    end
    tb_note($sformatf("%0d reads spanned two or more slices", crossing));
    if (crossing == 0) tb_error("cover point not reached: no read spanned two slices");
    check_counters();
  endtask

  `TB_TEST(read_queue_id_order)
  `TB_TEST(read_queue_same_slice)
  `TB_TEST(read_queue_full)
  `TB_TEST(read_queue_rw_line)
  `TB_TEST(read_queue_reset)
  `TB_TEST(read_queue_random)
