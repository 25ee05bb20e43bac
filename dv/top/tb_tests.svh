  // COVER POINTS
  longint cover_base[32];

  task automatic cover_start();
    foreach (cover_base[i]) cover_base[i] = outcome_count[i];
  endtask

  // A directed test fails when its stimulus did not reach the outcome it is about
  task automatic cover_need(outcome_e outcome, string what);
    if (outcome_count[outcome] == cover_base[outcome])
      tb_error($sformatf("cover point not reached: %s (%s)", what, outcome.name()));
  endtask

  // SETUP HELPERS
  task automatic check_identity();
    logic [31:0] value;
    apb_read(REG_ID, value);
    if (value != 32'h534C4301) tb_error($sformatf("ID reads %08h", value));
    apb_read(REG_CONFIG, value);
    if (value != ((NSLICES == 8) ? 32'h10102482 : 32'h10101221))
      tb_error($sformatf("CONFIG reads %08h", value));
  endtask

  task automatic set_backpressure(int percent);
    req_valid_gap = percent;
    req_ready_gap = percent;
    mem_ready_gap = percent;
    mem_valid_gap = percent;
  endtask

  task automatic set_latency(int low, int high);
    mem_lat_min = low;
    mem_lat_max = high;
  endtask

  function automatic int open_count(ref axi_txn list[$]);
    axi_txn keep[$];
    foreach (list[i]) if (!list[i].done) keep.push_back(list[i]);
    list = keep;
    return list.size();
  endfunction

  task automatic wait_all(ref axi_txn list[$]);
    foreach (list[i]) wait_txn(list[i]);
  endtask

  // Wait until traffic has stopped and every allocating fetch has installed
  task automatic wait_quiet();
    int open;
    wait_idle();
    do begin
      open = 0;
      foreach (mshr_open[line]) if (!mshr_open[line].noalloc) open++;
      if (open > 0) wait_cycles(8);
    end while (open > 0);
    wait_cycles(8);
  endtask

  // Lines that share one set of one slice
  function automatic void set_lines(int slice, int set, int count, int first_tag,
                                    ref la_t lines[$]);
    for (int i = 0; i < count; i++) lines.push_back(make_line(slice, set, longint'(first_tag + i)));
  endfunction

  function automatic axi_txn partial_write(int port, int id, la_t line, int offset, int bytes,
                                           int part, int hint = 0);
    int size;
    size = (bytes >= 8) ? 3 : ((bytes >= 4) ? 2 : 0);
    return make_write(port, id, {line, 6'(offset)}, bytes / (1 << size) - 1, size, 1, part, hint);
  endfunction

  // WORKERS
  // Background traffic is counted here rather than with wait fork, which does
  // not reach processes spawned further down.
  int workers;

  task automatic wait_workers();
    while (workers > 0) @(posedge clk);
  endtask

  // REQUESTER MODELS
  // WRAP bursts start at a random beat unless +wrap_at_zero is given
  bit wrap_start = !$test$plusargs("wrap_at_zero");

  // CPU cluster: every size, WRAP critical word first, narrow and unaligned, several IDs, exclusive pairs
  function automatic axi_txn cpu_txn(int port, la_t line, int part, bit write, int poison_pct);
    int form;
    int id;
    int hint;
    int offset;
    int size;
    axi_txn t;
    form = urange(0, 4);
    id = urange(0, 7);
    hint = chance(85) ? 0 : (chance(60) ? 2 : (chance(50) ? 1 : 3));
    case (form)
      0: begin
        offset = wrap_start ? urange(0, MEM_BEATS - 1) * BUS_BYTES : 0;
        size = BUS_SIZE;
        t = write ? make_write(port, id, {line, 6'(offset)}, MEM_BEATS - 1, size, 2, part, hint, 0, chance(30), poison_pct)
                  : make_read(port, id, {line, 6'(offset)}, MEM_BEATS - 1, size, 2, part, hint);
      end
      1: begin
        offset = wrap_start ? urange(0, 7) * 8 : 0;
        t = write ? make_write(port, id, {line, 6'(offset)}, 7, 3, 2, part, hint, 0, chance(30), poison_pct)
                  : make_read(port, id, {line, 6'(offset)}, 7, 3, 2, part, hint);
      end
      2: begin
        size = urange(0, BUS_SIZE);
        offset = urange(0, 63);
        t = write ? make_write(port, id, {line, 6'(offset)}, urange(0, 3), size, 1, part, hint, 0, chance(30), poison_pct)
                  : make_read(port, id, {line, 6'(offset)}, urange(0, 3), size, 1, part, hint);
      end
      3: begin
        size = urange(0, 3);
        offset = urange(0, 63) & ~((1 << size) - 1);
        t = write ? make_write(port, id, {line, 6'(offset)}, urange(0, 3), size, 0, part, hint, 0, chance(30), poison_pct)
                  : make_read(port, id, {line, 6'(offset)}, urange(0, 3), size, 0, part, hint);
      end
      default: begin
        t = write ? make_write(port, id, {line, 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, part, hint, 0, 0,
                               poison_pct) :
          make_read(port, id, {line, 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, part, hint);
      end
    endcase
    return t;
  endfunction

  task automatic cpu_traffic(int port, int count, la_t pool[$], int part, int max_open = 8,
                             int poison_pct = 0);
    axi_txn open_list[$];
    for (int n = 0; n < count; n++) begin
      axi_txn t;
      la_t line;
      while (open_count(open_list) >= max_open) @(posedge clk);
      line = pool[urange(0, pool.size()-1)];
      if (chance(8)) begin
        // Exclusive pair on one 8-byte word of the first four lines, which every
        // CPU port contends for; IDs are kept apart from ordinary traffic
        int id;
        int offset;
        axi_txn second;
        id = 8 + urange(0, 3);
        offset = urange(0, 1) * 8;
        line = pool[urange(0, 3)];
        t = make_read(port, id, {line, 6'(offset)}, 0, 3, 1, part, 0, 1);
        run_txn(t);
        wait_cycles(urange(0, 20));
        second = make_write(port, id, {line, 6'(offset)}, 0, 3, 1, part, 0, 1);
        submit(second);
        open_list.push_back(second);
      end else begin
        t = cpu_txn(port, line, part, chance(45), poison_pct);
        submit(t);
        open_list.push_back(t);
      end
      if (chance(20)) wait_cycles(urange(1, 10));
    end
    wait_all(open_list);
  endtask

  // GPU: long INCR read and write streams
  task automatic gpu_traffic(int port, int count, la_t base, int chunks, int part,
                             int max_open = 6);
    axi_txn open_list[$];
    int beats;
    beats = 512 / BUS_BYTES;
    for (int n = 0; n < count; n++) begin
      axi_txn t;
      la_t line;
      while (open_count(open_list) >= max_open) @(posedge clk);
      line = base + la_t'(urange(0, chunks - 1) * 8);
      if (chance(60))
        t = make_read(port, urange(0, 3), {line, 6'd0}, beats - 1, BUS_SIZE, 1, part, 0);
      else t = make_write(port, urange(0, 3), {line, 6'd0}, beats - 1, BUS_SIZE, 1, part, 0);
      submit(t);
      open_list.push_back(t);
    end
    wait_all(open_list);
  endtask

  // I/O stash agent: full-line and partial stash writes, some no-allocate traffic
  task automatic io_traffic(int port, int count, la_t pool[$], int part, int max_open = 4);
    axi_txn open_list[$];
    for (int n = 0; n < count; n++) begin
      axi_txn t;
      la_t line;
      int kind;
      while (open_count(open_list) >= max_open) @(posedge clk);
      line = pool[urange(0, pool.size() - 1)];
      kind = urange(0, 99);
      if (kind < 50) t = line_write(port, urange(16, 19), line, part, 1);
      else if (kind < 75)
        t = make_write(
          port, urange(16, 19), {line, 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, part, 1, 0, 1
        );
      else if (kind < 90)
        t = make_write(port, urange(16, 19), {line, 6'(urange(0, 7) * 8)}, 0, 3, 1, part, 2);
      else t = line_read(port, urange(16, 19), line, part, 2);
      submit(t);
      open_list.push_back(t);
    end
    wait_all(open_list);
  endtask

  task automatic spawn_cpu(int port, int count, la_t pool[$], int part, int max_open);
    workers++;
    fork
      begin
        cpu_traffic(port, count, pool, part, max_open);
        workers--;
      end
    join_none
  endtask

  // SMOKE
  task automatic test_smoke();
    la_t line;
    wait_init();
    check_identity();
    for (int port = 0; port < NPORTS; port++) begin
      line = la_t'(34'h100 + port * 7);
      run_txn(line_write(port, 1, line, 0));
      run_txn(line_read(port, 2, line, 0));
      run_txn(make_write(port, 3, {line + 34'd1, 6'd8}, 0, 2, 1, 0, 0));
      run_txn(make_read(port, 4, {line + 34'd1, 6'd4}, 3, 2, 1, 0, 0));
      run_txn(make_read(port, 5, {line + 34'd2, 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, 0, 2));
    end
    wait_quiet();
    check_counters();
  endtask

  // WRAP bursts that wrap inside a line and across two lines
  function automatic bit check_split(axi_txn t, la_t lines[$]);
    string got;
    got = "";
    foreach (t.ops[i]) got = {got, $sformatf(" %09h", t.ops[i].line)};
    if (t.ops.size() != lines.size()) begin
      tb_error($sformatf(
               "port %0d addr %010h split into lines%s, expected %0d ops",
               t.port,
               t.addr,
               got,
               lines.size()
               ));
      return 0;
    end
    foreach (lines[i]) begin
      if (t.ops[i].line != lines[i])
        tb_error($sformatf("port %0d addr %010h split into lines%s", t.port, t.addr, got));
      for (int j = 0; j < i; j++) begin
        if (t.ops[j].line == lines[i] && (t.ops[j].strb & t.ops[i].strb) != 0) begin
          tb_error($sformatf(
                   "port %0d addr %010h ops %0d and %0d share strobes", t.port, t.addr, j, i));
        end
      end
    end
    return 1;
  endfunction

  // The op before the wrap misses and fetches, the one after joins the fetch or hits
  function automatic void check_cut_line(axi_txn t, int first, int second);
    line_op early;
    line_op late;
    early = t.ops[first];
    late = t.ops[second];
    if (early.full || late.full || (early.strb | late.strb) != '1) begin
      tb_error($sformatf(
               "line %09h strobes %016h and %016h are not two halves of a full line",
               early.line,
               early.strb,
               late.strb
               ));
    end
    if (early.outcome != OUT_WR_MISS_PARTIAL || early.mshr == null || !early.mshr.fetched) begin
      tb_error($sformatf(
               "line %09h first op outcome %0d, expected a partial write miss with a fetch",
               early.line,
               early.outcome
               ));
    end
    if (late.outcome != OUT_WR_MERGE && late.outcome != OUT_WR_HIT) begin
      tb_error($sformatf(
               "line %09h second op outcome %0d, expected a merge or a hit", late.line, late.outcome
               ));
    end
  endfunction

  // The read op before the wrap asks for the upper beat and misses, the one after
  // asks for the lower beat and joins the fetch or hits
  function automatic void check_cut_read(axi_txn t, int first, int second);
    line_op early;
    line_op late;
    early = t.ops[first];
    late = t.ops[second];
    if (early.need != {{32{1'b1}}, 32'h0} || early.crit != 1 || late.need != {32'h0, {32{1'b1}}} || late.crit != 0) begin
      tb_error($sformatf(
               "line %09h read ops need %016h (beat %0d) and %016h (beat %0d), expected upper then lower half",
               early.line,
               early.need,
               early.crit,
               late.need,
               late.crit
               ));
    end
    if (early.outcome != OUT_RD_MISS) begin
      tb_error(
        $sformatf(
        "line %09h first read op outcome %0d, expected a read miss", early.line, early.outcome));
    end
    if (late.outcome != OUT_RD_MERGE && late.outcome != OUT_RD_HIT) begin
      tb_error(
        $sformatf(
        "line %09h second read op outcome %0d, expected a merge or a hit", late.line, late.outcome
        ));
    end
  endfunction

  task automatic test_wrap_split();
    wait_init();
    cover_start();
    for (int port = 0; port < NPORTS; port++) begin
      la_t line;
      axi_txn t;
      line = la_t'(34'h400 + port * 16);

      // Container of one line
      t = make_read(port, 1, {line, 6'(BUS_BYTES)}, MEM_BEATS - 1, BUS_SIZE, 2, 0, 0);
      run_txn(t);
      void'(check_split(t, '{line}));
      t = make_write(port, 2, {line + 34'd2, 6'(BUS_BYTES)}, MEM_BEATS - 1, BUS_SIZE, 2, 0, 0);
      run_txn(t);
      if (check_split(t, '{line + 34'd2, line + 34'd2})) check_cut_line(t, 0, 1);
      t = make_read(port, 3, {line + 34'd4, 6'd24}, 7, 3, 2, 0, 0);
      run_txn(t);
      void'(check_split(t, '{line + 34'd4}));
      t = make_write(port, 4, {line + 34'd6, 6'd40}, 7, 3, 2, 0, 0);
      run_txn(t);
      if (check_split(t, '{line + 34'd6, line + 34'd6})) check_cut_line(t, 0, 1);

      // Container of two lines
      t = make_read(port, 5, {line + 34'd9, 6'd32}, 2 * MEM_BEATS - 1, BUS_SIZE, 2, 0, 0);
      run_txn(t);
      if (check_split(t, '{line + 34'd9, line + 34'd8, line + 34'd9})) check_cut_read(t, 0, 2);
      t = make_write(port, 6, {line + 34'd11, 6'd32}, 2 * MEM_BEATS - 1, BUS_SIZE, 2, 0, 0);
      run_txn(t);
      if (check_split(t, '{line + 34'd11, line + 34'd10, line + 34'd11})) check_cut_line(t, 0, 2);
      if (t.ops.size() == 3 && t.ops[1].outcome != OUT_WR_MISS_FULL) begin
        tb_error(
          $sformatf(
          "line %09h outcome %0d, expected a full-line write miss", t.ops[1].line, t.ops[1].outcome
          ));
      end

      run_txn(line_read(port, 7, line + 34'd2, 0));
      run_txn(line_read(port, 7, line + 34'd6, 0));
      run_txn(line_read(port, 7, line + 34'd10, 0));
      run_txn(line_read(port, 7, line + 34'd11, 0));
    end
    wait_quiet();
    check_counters();
    cover_need(OUT_WR_MISS_PARTIAL, "WRAP write cut at the wrap");
  endtask

  // SMOKE DIRECTED TRAFFIC
  // Every port works in its own 64 KiB of the private region. Reads and
  // writes use the port number as their ID.
  localparam logic [39:0] SMOKE_PRIVATE = 40'h00_8000_0000;
  localparam logic [39:0] SMOKE_SHARED = 40'h00_4000_0000;  // read only

  function automatic logic [39:0] private_base(int port);
    return SMOKE_PRIVATE + 40'(port) * 40'h1_0000;
  endfunction

  // The steps are built as data and run by one loop, because Verilator inlines
  // every task call of a test into its coroutine and a long list of calls
  // makes a function that takes the C++ compiler most of an hour.
  class smoke_step;
    axi_txn group[$];     // submitted together
    logic [39:0] addr;
    int reads = -1;       // memory reads of the line at addr once the group is done
    bit need_hit;         // some write of the group must hit
    string what;
  endclass

  function automatic smoke_step new_step(ref smoke_step steps[$]);
    smoke_step step = new;
    steps.push_back(step);
    return step;
  endfunction

  function automatic void step_read(ref smoke_step steps[$], input int port, logic [39:0] addr,
                                    int len, int size, int burst = 1, int part = 0, int hint = 0);
    smoke_step step = new_step(steps);
    step.group.push_back(make_read(port, port, addr, len, size, burst, part, hint));
  endfunction

  function automatic void step_line(ref smoke_step steps[$], input int port, logic [39:0] addr,
                                    int part = 0, int hint = 0);
    step_read(steps, port, addr, MEM_BEATS - 1, BUS_SIZE, 1, part, hint);
  endfunction

  function automatic void step_write(ref smoke_step steps[$], input int port, logic [39:0] addr,
                                     int len, int size, bit full, int part = 0, int hint = 0);
    smoke_step step = new_step(steps);
    step.group.push_back(make_write(port, port, addr, len, size, 1, part, hint, 0, !full));
  endfunction

  function automatic void step_expect(ref smoke_step steps[$], input logic [39:0] addr, int reads,
                                      string what);
    smoke_step step = new_step(steps);
    step.addr = addr;
    step.reads = reads;
    step.what = what;
  endfunction

  function automatic void expect_mem_reads(logic [39:0] addr, int expected, string what);
    if (mem_reads_of(addr[39:6]) != expected) begin
      tb_error($sformatf(
               "%s: line %010h read from memory %0d times, expected %0d",
               what,
               addr,
               mem_reads_of(
                 addr[39:6]
               ),
               expected
               ));
    end
  endfunction

  function automatic void smoke_steps(ref smoke_step steps[$]);
    logic [39:0] addr;
    smoke_step step;
    axi_txn burst;

    // Read miss, then hit
    for (int port = 0; port < NPORTS; port++) begin
      addr = private_base(port) + 40'h40;
      step_line(steps, port, addr);
      step_expect(steps, addr, 1, "read miss");
      step_line(steps, port, addr);
      step_expect(steps, addr, 1, "read hit");
    end

    // Full-line write miss
    for (int port = 0; port < NPORTS; port++) begin
      addr = private_base(port) + 40'h1000;
      step_write(steps, port, addr, MEM_BEATS - 1, BUS_SIZE, 1);
      step_line(steps, port, addr);
      step_expect(steps, addr, 0, "full-line write miss");
    end

    // Narrow partial writes
    for (int port = 0; port < NPORTS; port++) begin
      addr = private_base(port) + 40'h2000;
      step_write(steps, port, addr + 40'h4, 2, 2, 0);
      step_line(steps, port, addr);
      step_expect(steps, addr, 1, "partial write miss");
      step_write(steps, port, addr + 40'h23, 0, 0, 1);
      step_write(steps, port, addr + 40'h30, 3, 1, 0);
      step_line(steps, port, addr);
      step_expect(steps, addr, 1, "partial write hit");
    end

    // No-allocate write and reads
    for (int port = 0; port < NPORTS; port++) begin
      addr = private_base(port) + 40'h3000;
      step_write(steps, port, addr + 40'h8, 1, 3, 0, port, HINT_NOALLOC);
      step_line(steps, port, addr);
      step_expect(steps, addr, 1, "read after write-around");
      step_line(steps, port, addr + 40'h40, port, HINT_NOALLOC);
      step_line(steps, port, addr + 40'h40, port, HINT_NOALLOC);
      step_expect(steps, addr + 40'h40, 2, "no-allocate read miss");
    end

    // WRAP reads, critical word first
    for (int port = 0; port < NPORTS; port++) begin
      addr = private_base(port) + 40'h4000;
      step_read(steps, port, addr + 40'h40 - 40'(BUS_BYTES), MEM_BEATS - 1, BUS_SIZE, 2);
      step_read(steps, port, addr + 40'h80 + 40'h18, 7, 3, 2);
      step_read(steps, port, addr + 40'h100 + 40'h60, 3, (BUS_SIZE > 5) ? 5 : BUS_SIZE, 2);
    end

    // INCR bursts across lines and slices
    for (int port = 0; port < NPORTS; port++) begin
      addr = private_base(port) + 40'h5000;
      step_write(steps, port, addr + 40'h20, 19, BUS_SIZE, 0);
      step_read(steps, port, addr + 40'h10, 21, BUS_SIZE);
      step_read(steps, port, addr + 40'h7, 40, 3);
    end

    // One line read by every port together
    addr = SMOKE_PRIVATE + 40'h8_0000;
    step = new_step(steps);
    for (int port = 0; port < NPORTS; port++)
    step.group.push_back(make_read(port, 3, addr, MEM_BEATS - 1, BUS_SIZE, 1, 0, 0));
    step_expect(steps, addr, 1, "reads of one line from every port");

    // One line written by every port together, each to its own word
    addr = SMOKE_PRIVATE + 40'h8_0040;
    step = new_step(steps);
    for (int port = 0; port < NPORTS; port++)
    step.group.push_back(make_write(port, 3, addr + 40'(8 * port), 0, 3, 1, 0, 0));
    for (int port = 0; port < NPORTS; port++) step_line(steps, port, addr);

    // Poisoned writes: hit, write-around and write-back
    for (int port = 0; port < NPORTS; port++) begin
      addr = private_base(port) + 40'h7000;
      burst = make_write(port, port, addr, MEM_BEATS - 1, BUS_SIZE, 1, 0, 0);
      burst.wuser[0][0] = 1'b1;
      step = new_step(steps);
      step.group.push_back(burst);
      step_line(steps, port, addr);
      burst = make_write(port, port, addr + 40'h40, 0, 2, 1, port, HINT_NOALLOC);
      burst.wuser[0] = '1;
      step = new_step(steps);
      step.group.push_back(burst);
      step_line(steps, port, addr + 40'h40);
      step_write(steps, port, addr + 40'h40, 0, 3, 1);
      step_line(steps, port, addr + 40'h40);
    end

    // Writes to a line while its fill is in flight. The fill arrives early in
    // the stream, so the line must install and later writes hit.
    addr = SMOKE_PRIVATE + 40'h9_0000;
    step = new_step(steps);
    step.need_hit = 1;
    for (int n = 0; n < 40; n++)
    step.group.push_back(make_write(n % NPORTS, 5, addr + 40'(8 * (n % 8)), 0, 3, 1, 0, 0));
    step_line(steps, 0, addr);
  endfunction

  task automatic test_smoke_basic();
    smoke_step steps[$];
    wait_init();
    smoke_steps(steps);
    foreach (steps[i]) begin
      int write_hits;
      foreach (steps[i].group[j]) submit(steps[i].group[j]);
      foreach (steps[i].group[j]) wait_txn(steps[i].group[j]);
      if (steps[i].reads >= 0) expect_mem_reads(steps[i].addr, steps[i].reads, steps[i].what);
      write_hits = 0;
      foreach (steps[i].group[j]) if (steps[i].group[j].ops[0].outcome == OUT_WR_HIT) write_hits++;
      if (steps[i].need_hit && write_hits == 0)
        tb_error("no write of the stream hit its line, so the install waited for the whole stream");
    end
    wait_quiet();
    check_counters();
  endtask

  // SMOKE RANDOM MIX
  // Lines of one set of slice 0 are dealt out to the ports, and every port
  // writes lines of one set of slice 1, so victims, write-backs and merges
  // occur. A port holds back a write that overlaps one of its own open bursts.
  function automatic axi_txn smoke_burst(int port, la_t alias_lines[$], la_t shared_lines[$],
                                         int poison_pct);
    bit write;
    logic [39:0] addr;
    int size;
    int pick;
    int len;
    int burst;
    axi_txn t;
    write = chance(50);
    if (!write && urange(0, 3) == 0) begin
      addr = SMOKE_SHARED + 40'(urange(0, 'h1fff));
    end else begin
      pick = urange(0, 5);
      if (pick < 2) addr = {alias_lines[urange(0, alias_lines.size()-1)], 6'(urange(0, 63))};
      else if (pick < 4) addr = {shared_lines[urange(0, shared_lines.size()-1)], 6'(urange(0, 63))};
      else addr = SMOKE_PRIVATE + 40'(port) * 40'h10_0000 + 40'(urange(0, 'h3fff));
    end
    size = urange(0, BUS_SIZE);
    pick = urange(0, 9);
    if (pick < 6) begin
      burst = 1;
      len = (pick < 3) ? urange(0, 3) : urange(0, 15);
      if (pick == 0) begin
        size = BUS_SIZE;
        addr &= ~40'h3F;
        len = MEM_BEATS - 1;
      end
      if (int'(addr[11:0]) + ((len + 1) << size) > 4096) addr &= ~40'hFFF;
    end else if (pick < 9) begin
      burst = 2;
      len = (1 << urange(1, 4)) - 1;
      addr &= ~((40'd1 << size) - 1);
    end else begin
      burst = 0;
      len = urange(0, 3);
    end
    if (!write)
      return make_read(port, urange(0, 3), addr, len, size, burst, urange(0, 15), urange(0, 3));
    t = make_write(port, urange(0, 3), addr, len, size, burst, urange(0, 15), urange(0, 3), 0,
                   urange(0, 2) != 0);
    foreach (t.wuser[beat]) if (chance(poison_pct)) t.wuser[beat][urange(0, LANES-1)] = 1'b1;
    return t;
  endfunction

  function automatic bit shares_line(axi_txn a, axi_txn b);
    foreach (a.ops[i]) foreach (b.ops[j]) if (a.ops[i].line == b.ops[j].line) return 1;
    return 0;
  endfunction

  axi_txn smoke_written[$];

  task automatic smoke_random_port(int port, int count, int max_live, int poison_pct,
                                   la_t alias_lines[$], la_t shared_lines[$]);
    axi_txn live[$];
    for (int n = 0; n < count; n++) begin
      axi_txn t;
      bit blocked;
      t = smoke_burst(port, alias_lines, shared_lines, poison_pct);
      clip_4k(t);
      build_ops(t);
      do begin
        blocked = open_count(live) >= max_live;
        foreach (live[i]) if ((t.write || live[i].write) && shares_line(t, live[i])) blocked = 1;
        if (blocked) @(posedge clk);
      end while (blocked);
      submit(t);
      live.push_back(t);
      if (t.write) smoke_written.push_back(t);
    end
    wait_all(live);
  endtask

  task automatic test_smoke_random();
    la_t alias_lines[NPORTS][$];
    la_t shared_lines[$];
    la_t pool[$];
    axi_txn checks[$];
    bit shared[la_t];
    bit seen[la_t];
    int count;
    int max_live;
    int poison_pct;
    count = knob("bursts", 300) / NPORTS;
    max_live = knob("live", 8);
    poison_pct = knob("poison", 5);
    wait_init();
    set_lines(0, 37, 20 * NPORTS, 600, pool);
    foreach (pool[i]) alias_lines[i%NPORTS].push_back(pool[i]);
    set_lines(1 % NSLICES, 38, 24, 700, shared_lines);
    req_ready_gap = 100 - knob("ready", 80);

    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            smoke_random_port(p, count, max_live, poison_pct, alias_lines[p], shared_lines);
            workers--;
          end
        join_none
      end
    join
    wait_workers();
    req_ready_gap = 0;

    // Read back every line written, shared lines from every port
    foreach (shared_lines[i]) shared[shared_lines[i]] = 1;
    foreach (smoke_written[i]) begin
      foreach (smoke_written[i].ops[j]) begin
        la_t line;
        line = smoke_written[i].ops[j].line;
        if (seen.exists(line)) continue;
        seen[line] = 1;
        for (int port = 0; port < NPORTS; port++) begin
          if (port == smoke_written[i].port || shared.exists(line)) begin
            checks.push_back(line_read(port, 1, line, 0));
            submit(checks[$]);
          end
        end
      end
    end
    tb_note($sformatf(
            "random mix done, %0d writes, %0d lines read back", smoke_written.size(), seen.size()));
    wait_all(checks);
    wait_quiet();
    check_counters();
  endtask

  // RANDOM MIX
  // Reads of lines that no other requester touches, into the sets of the pool, with the
  // fill answered SLVERR or DECERR. No write can merge into such a fetch, so every
  // one of them must be dropped at its install.
  task automatic failed_fills(int count, la_t pool[$], int spacing);
    axi_txn open_list[$];
    for (int n = 0; n < count; n++) begin
      la_t line;
      axi_txn t;
      wait_cycles(urange(spacing / 2, spacing));
      line = pool[urange(0, pool.size() - 1)];
      line = make_line(slice_of(line), set_of_line(line), 700 + n);
      forced_rd_err[line] = chance(50) ? 2 : 3;
      t = line_read(n % NPORTS, 20 + n % 4, line, 0);
      submit(t);
      open_list.push_back(t);
    end
    wait_all(open_list);
  endtask

  // Exclusive pairs on pool lines with a plain write between, so every exclusive write fails
  task automatic failed_exclusives(int count, la_t pool[$], int spacing);
    for (int n = 0; n < count; n++) begin
      int port;
      la_t line;
      axi_txn t;
      wait_cycles(urange(spacing / 2, spacing));
      port = n % NPORTS;
      line = pool[urange(0, pool.size() - 1)];
      run_txn(make_read(port, 24, {line, 6'd0}, 0, 3, 1, 0, 0, 1));
      run_txn(partial_write(port, 25, line, 8, 8, 0));
      t = make_write(port, 24, {line, 6'd0}, 0, 3, 1, 0, 0, 1);
      run_txn(t);
      if (t.bresp != 0)
        tb_error($sformatf(
                 "exclusive write after a plain write to line %09h answered %0d", line, t.bresp));
    end
  endtask

  // Pools overlap so that the requesters meet on lines, sets and resources.
  task automatic random_mix(int count, bit errors);
    la_t cpu_pool[$];
    la_t io_pool[$];
    for (int slice = 0; slice < NSLICES; slice++) begin
      for (int set = 0; set < 4; set++) set_lines(slice, 40 + set, 20, 3, cpu_pool);
      // Lines at the top of the 40-bit address space use every tag bit
      set_lines(slice, 40, 4, (1 << (24 - KBITS)) - 4, cpu_pool);
    end
    for (int i = 0; i < 48; i++) io_pool.push_back(cpu_pool[urange(0, cpu_pool.size()-1)]);
    if (errors) begin
      mem_rd_err_pct = 2;
      mem_wr_err_pct = 1;
      for (int i = 0; i < 12; i++)
      poison_memory(cpu_pool[urange(0, cpu_pool.size()-1)], urange(0, 7));
    end
    slc_part_set(0, 16'h00FF);
    slc_part_set(2, 16'h0F00);
    slc_part_set(3, 16'hF000);
    slc_part_set(4, 16'h0000);
    slc_commit();
    fork
      cpu_traffic(0, count, cpu_pool, 0, 8, errors ? 2 : 0);
      cpu_traffic(NPORTS - 1, count / 2, cpu_pool, 4, 4);
      if (NPORTS == 4) cpu_traffic(1, count, cpu_pool, 0, 8);
      gpu_traffic((NPORTS == 4) ? 2 : 1, count / 4, cpu_pool[0] & ~34'hFFF, 16, 2);
      io_traffic(NPORTS - 1, count / 2, io_pool, 3);
      if (errors) failed_fills(count / 50, cpu_pool, 400);
      if (errors) failed_exclusives(count / 50, cpu_pool, 400);
    join
    wait_quiet();
    mem_rd_err_pct = 0;
    mem_wr_err_pct = 0;
    check_counters();
  endtask

  task automatic test_random_mix();
    wait_init();
    cover_start();
    set_backpressure(25);
    set_latency(10, 120);
    random_mix(400, 1);
    cover_need(OUT_RD_MERGE, "read joined an open fetch");
    cover_need(OUT_WR_MERGE, "write merged");
    cover_need(OUT_PARK, "park");
    cover_need(OUT_WR_AROUND, "write-around");
    cover_need(OUT_RD_MISS_NOALLOC, "no-allocate read miss");
    cover_need(OUT_WR_MISS_FULL, "full-line write miss");
    cover_need(OUT_EXCL_FAIL, "exclusive failure");
    cover_need(OUT_INSTALL_DROP, "failed fill dropped");
  endtask

  task automatic test_random_clean();
    wait_init();
    set_backpressure(0);
    set_latency(20, 60);
    random_mix(400, 0);
  endtask

  // One set of one slice shared by every port, so misses, victims, write-backs and parks meet
  task automatic test_one_set();
    la_t pool[$];
    wait_init();
    cover_start();
    set_backpressure(20);
    set_latency(30, 200);
    set_lines(1 % NSLICES, 77, 24, 9, pool);
    for (int port = 0; port < NPORTS; port++) spawn_cpu(port, 250, pool, 0, 6);
    wait_workers();
    wait_quiet();
    check_counters();
    cover_need(OUT_PARK, "park");
    cover_need(OUT_RD_FORWARD, "forward from a write-back");
    cover_need(OUT_RD_MERGE, "read joined an open fetch");
  endtask

  // RESET
  task automatic reset_during_traffic(int delay);
    la_t pool[$];
    for (int set = 0; set < 8; set++) set_lines(0, set, 20, 1, pool);
    fork
      begin
        fork
          cpu_traffic(0, 100000, pool, 0, 8);
          io_traffic(NPORTS - 1, 100000, pool, 0);
        join_none
        wait_cycles(delay);
        disable fork;
      end
    join
    // Requesters, memory and block are reset together
    rst_n <= 0;
    in_reset = 1;
    wait_cycles(4);
    reset_model();
    mem_rd_busy.delete();
    mem_wr_busy.delete();
    wait_cycles(8);
  endtask

  task automatic release_reset_with_access(la_t line, output axi_txn t);
    logic [31:0] value;
    t = line_read(0, 3, line, 0);
    @(negedge clk);
    rst_n <= 1;
    in_reset = 0;
    submit(t);
    last_progress = cycle;
    apb_read(REG_STATUS, value);
    if (value[1]) tb_error("STATUS.INIT_DONE set right after reset");
    apb_read(REG_ID, value);
    if (value != 32'h534C4301) tb_error($sformatf("ID reads %08h right after reset", value));
  endtask

  task automatic test_reset();
    axi_txn first;
    wait_init();
    set_backpressure(20);
    reset_during_traffic(3000);
    release_reset_with_access(make_line(0, 2, 5), first);
    wait_txn(first);
    if (first.t_addr < 0 || first.aborted)
      tb_error("access in the first cycle after reset was not served");
    // Reset again during initialization
    wait_cycles(300);
    reset_during_traffic(0);
    release_reset_with_access(make_line(0, 3, 5), first);
    wait_txn(first);
    wait_init();
    begin
      la_t pool[$];
      for (int set = 0; set < 8; set++) set_lines(0, set, 20, 1, pool);
      cpu_traffic(0, 200, pool, 0, 8);
    end
    wait_quiet();
    check_counters();
  endtask

  // REFERENCE STREAM
  // A Comparison of Capacity Management Schemes for Shared CMP Caches, Section 2.2, Figure 1:
  // A, C, E and F resident in a 4-way set, then B A B C B E B F B A.
  task automatic test_paper_fig1();
    la_t lines[$];
    string stream;
    string names;
    string outcomes;
    int slice;
    int set;
    stream = "BABCBEBFBA";
    names = "ABCEF";
    slice = NSLICES - 1;
    set = 300;
    wait_init();
    set_lines(slice, set, 5, 40, lines);
    slc_part_set(1, 16'h000F);
    slc_part_set(2, 16'h000F);
    slc_commit();
    foreach (names[i]) begin
      if (names[i] != "B") begin
        run_txn(line_read(0, 1, lines[i], 1));
        wait_quiet();
      end
    end
    outcomes = "";
    foreach (stream[i]) begin
      int index;
      int part;
      bit hit;
      set_state s;
      index = 0;
      foreach (names[j]) if (names[j] == stream[i]) index = j;
      part = (stream[i] == "B") ? 2 : 1;
      s = get_set(slice, set);
      hit = find_way(s, lines[index]) >= 0;
      outcomes = {outcomes, hit ? "H" : "M"};
      run_txn(line_read(0, 1, lines[index], part));
      wait_quiet();
    end
    tb_note(
      $sformatf(
      "reference stream %s, model outcomes %s (LRU in the paper: MMHMHMHMHM)", stream, outcomes));
    for (int i = 0; i < 5; i++) begin
      set_state s;
      s = get_set(slice, set);
      if (find_way(s, lines[i]) >= 4) tb_error("a line of the stream left ways 0 to 3");
    end
    check_counters();
  endtask

  // ISOLATION
  // Partition 1 owns ways 0-3 and reads a resident working set, alone and then
  // while partitions 2 and 3 thrash the same sets.
  task automatic victim_rounds(int rounds, la_t lines[$], output longint hit_delta,
                               output longint reg_delta, output longint miss_delta);
    longint model_before;
    longint miss_before;
    longint reg_before;
    longint reg_after;
    axi_txn open_list[$];
    model_before = hits[1];
    miss_before = misses[1];
    slc_hits(1, reg_before);
    for (int round = 0; round < rounds; round++) begin
      foreach (lines[i]) begin
        axi_txn t;
        while (open_count(open_list) >= 8) @(posedge clk);
        t = line_read(0, i % 4, lines[i], 1);
        submit(t);
        open_list.push_back(t);
      end
    end
    wait_all(open_list);
    wait_cycles(20);
    slc_hits(1, reg_after);
    hit_delta = hits[1] - model_before;
    miss_delta = misses[1] - miss_before;
    reg_delta = reg_after - reg_before;
  endtask

  task automatic test_isolation();
    la_t victim[$];
    la_t aggressor[$];
    longint alone;
    longint alone_reg;
    longint alone_misses;
    longint shared;
    longint shared_reg;
    longint shared_misses;
    longint evicted_before;
    longint thrash_before;
    longint thrash;
    longint occupancy;
    longint evicted;
    longint expected;
    wait_init();
    slc_part_set(1, 16'h000F);
    slc_part_set(2, 16'h0FF0);
    slc_part_set(3, 16'hF000);
    slc_commit();
    for (int slice = 0; slice < NSLICES; slice++) begin
      for (int set = 0; set < 4; set++) begin
        set_lines(slice, 500 + set, 4, 100, victim);
        set_lines(slice, 500 + set, 40, 200, aggressor);
      end
    end
    foreach (victim[i]) run_txn(line_read(0, 0, victim[i], 1));
    wait_quiet();
    evicted_before = evicted_part[1];
    thrash_before = evicted_part[2] + evicted_part[3];

    // Alone, then with aggressors
    victim_rounds(4, victim, alone, alone_reg, alone_misses);
    set_backpressure(10);
    for (int port = 1; port < NPORTS; port++) spawn_cpu(port, 300, aggressor, 2 + (port % 2), 8);
    victim_rounds(4, victim, shared, shared_reg, shared_misses);
    wait_workers();
    wait_quiet();

    evicted = evicted_part[1] - evicted_before;
    thrash = evicted_part[2] + evicted_part[3] - thrash_before;
    expected = longint'(4 * victim.size());
    slc_occupancy(1, occupancy);
    tb_note($sformatf(
            "isolation: partition 1 hits %0d alone, %0d with aggressors (registers %0d, %0d), %0d evictions, aggressors evicted %0d of their own lines",
            alone,
            shared,
            alone_reg,
            shared_reg,
            evicted,
            thrash
            ));
    figure("isolation_hit_change", $sformatf(
           "%0d", (alone > shared) ? alone - shared : shared - alone), "hits", "== 0");
    figure("isolation_evictions", $sformatf("%0d", evicted), "lines", "== 0");
    if (alone != shared || alone_reg != shared_reg || alone != expected) begin
      tb_error(
        $sformatf(
        "partition 1 hit count changed under aggressor traffic, expected %0d in both runs", expected
        ));
    end
    if (alone_misses != 0 || shared_misses != 0)
      tb_error(
        $sformatf(
        "partition 1 missed %0d times alone and %0d with aggressors", alone_misses, shared_misses));
    if (evicted != 0) tb_error("partition 1 lines were evicted by other partitions");
    if (occupancy != longint'(victim.size()))
      tb_error($sformatf("OCCUPANCY1 reads %0d, expected %0d", occupancy, victim.size()));
    if (thrash < 100)
      tb_error($sformatf(
               "aggressors evicted only %0d of their own lines, too few to thrash the sets", thrash
               ));
    check_counters();
  endtask

  // PERFORMANCE
  // Flags shared with forked generators live in the module, because a fork
  // takes its own copy of a task's automatic variables.
  bit stream_stop;
  bit commits_stop;

  function automatic int knob(string name, int fallback);
    int value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return fallback;
  endfunction

  // Size and length of a read of bytes, in the widest beats that fit
  function automatic axi_txn sized_read(int port, int id, logic [39:0] addr, int bytes, int part);
    int size;
    size = (bytes < BUS_BYTES) ? $clog2(bytes) : BUS_SIZE;
    return make_read(port, id, addr, bytes / (1 << size) - 1, size, 1, part, 0);
  endfunction

  function automatic int fetch_misses();
    return int'(outcome_count[OUT_RD_MISS] + outcome_count[OUT_RD_MISS_NOALLOC] + outcome_count[OUT_WR_MISS_PARTIAL]);
  endfunction

  // READ-HIT BANDWIDTH
  // The pair pattern reads lines 2i and 2i+1 of 128 resident lines per port,
  // with up to 24 reads open on 16 IDs. The sweep pattern walks 256 resident
  // lines per port on 8 IDs and keeps at most four reads queued ahead of AR.
  function automatic logic [39:0] sweep_base(int port);
    return 40'h00_1000_0000 + (40'(port) << 20) + 40'(64 * 37 * port);
  endfunction

  // An offset sweep reads the even line starts first and the odd ones in a
  // second pass, because two ops on one line back to back would measure the
  // same-set hold of the tag pipeline instead of the data path.
  function automatic logic [39:0] stream_addr(bit sweep, int port, int n, int bytes, int offset);
    int line;
    int half;
    if (!sweep) return {la_t'(34'h20000 + port * 256 + (n % 64) * 2), 6'd0} + 40'(offset);
    line = (offset != 0) ? (2 * n) % 256 + ((2 * n) / 256) % 2 : n % 256;
    half = (bytes < 64) ? (n / 256) % 2 : 0;
    return sweep_base(port) + 40'(64 * line + 32 * half + offset);
  endfunction

  task automatic hit_stream(int bytes, int offset, bit sweep, output real bandwidth);
    longint start_beats[NPORTS];
    longint misses_before;
    longint reads_before;
    int window;
    int ramp;
    int ids;
    window = 3000;
    ramp = sweep ? 300 : 400;
    ids = sweep ? 8 : 16;

    // Warm-up
    for (int port = 0; port < NPORTS; port++) begin
      if (!sweep) begin
        for (int i = 0; i < 64; i++) begin
          submit(line_read(port, 0, la_t'(34'h20000 + port * 256 + i * 2), 0));
          submit(line_read(port, 1, la_t'(34'h20000 + port * 256 + i * 2 + 1), 0));
        end
      end
    end
    if (sweep) begin
      for (int line = 0; line < 256 + ((offset != 0) ? 1 : 0); line++) begin
        for (int port = 0; port < NPORTS; port++) begin
          while (ar_queue[port].size() >= 8) @(posedge clk);
          submit(line_read(port, line % 8, la_t'(sweep_base(port) >> 6) + la_t'(line), 0));
        end
      end
    end
    wait_quiet();
    misses_before = 0;
    for (int part = 0; part < 16; part++) misses_before += misses[part];
    reads_before = mem_reads;

    // Stream and measure
    stream_stop = 0;
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            axi_txn open_list[$];
            int n;
            n = 0;
            while (!stream_stop) begin
              logic [39:0] addr;
              int id;
              axi_txn t;
              if (open_count(
                  open_list
                ) >= (sweep ? 256 : 24) || (sweep && ar_queue[p].size() >= 4)) begin
                @(posedge clk);
                continue;
              end
              addr = stream_addr(sweep, p, n, bytes, offset);
              id = n % ids;
              n++;
              if (int'(addr[11:0]) + bytes > 4096) continue;
              t = sized_read(p, id, addr, bytes, 0);
              submit(t);
              open_list.push_back(t);
            end
            wait_all(open_list);
            workers--;
          end
        join_none
      end
      begin
        wait_cycles(ramp);
        for (int port = 0; port < NPORTS; port++) start_beats[port] = req_r_beats[port];
        wait_cycles(window);
        bandwidth = 0;
        for (int port = 0; port < NPORTS; port++) begin
          real port_bw;
          port_bw = real'(req_r_beats[port] - start_beats[port]) * BUS_BYTES / window;
          tb_note($sformatf("port %0d read %.1f B/cycle", port, port_bw));
          bandwidth += port_bw;
        end
        stream_stop = 1;
      end
    join
    wait_workers();
    wait_quiet();

    // Every read of the stream must hit
    begin
      longint misses_after;
      misses_after = 0;
      for (int part = 0; part < 16; part++) misses_after += misses[part];
      if (misses_after != misses_before)
        tb_error($sformatf("%0d read misses in the resident stream", misses_after - misses_before));
      if (mem_reads != reads_before)
        tb_error($sformatf("%0d memory reads in the resident stream", mem_reads - reads_before));
    end
  endtask

  task automatic report_hit_stream(int bytes, int offset, bit sweep, real bandwidth);
    real target;
    string name;
    target = (NPORTS == 4) ? 115.0 : 29.0;
    name = $sformatf("read_hit_bw_%0db%s_%s", bytes, (offset != 0) ? $sformatf("_at%0d", offset) : "", sweep ? "sweep" : "pairs");
    figure(name, $sformatf("%.1f", bandwidth), "B/cycle", $sformatf(">= %0.0f", target));
    if (bandwidth < target)
      tb_error($sformatf(
               "read-hit bandwidth %.1f B/cycle misses the target of %.0f", bandwidth, target));
  endtask

  task automatic test_hit_bandwidth();
    real bandwidth;
    int bytes;
    int offset;
    bit sweep;
    bytes = knob("burst_bytes", 128);
    offset = knob("offset", 0);
    sweep = $test$plusargs("sweep");
    wait_init();
    hit_stream(bytes, offset, sweep, bandwidth);
    report_hit_stream(bytes, offset, sweep, bandwidth);
  endtask

  // B2: slc8 streams 2-beat bursts starting 32 B into a line, slc2 streams 32 B bursts
  task automatic test_beat_mask_bandwidth();
    real bandwidth;
    int bytes;
    wait_init();
    bytes = (NPORTS == 4) ? 64 : 32;
    hit_stream(bytes, 32, 0, bandwidth);
    report_hit_stream(bytes, 32, 0, bandwidth);
  endtask

  // READ-HIT LATENCY
  task automatic test_hit_latency();
    longint worst;
    longint total;
    int samples;
    int bytes;
    int lines;
    bytes = knob("burst_bytes", BUS_BYTES);
    lines = knob("lines", 8);
    wait_init();
    worst = 0;
    total = 0;
    samples = 0;
    for (int port = 0; port < NPORTS; port++) begin
      for (int i = 0; i < lines; i++) begin
        la_t line;
        axi_txn t;
        line = la_t'(34'h30000 + port * 64 + i);
        run_txn(line_read(port, 0, line, 0));
        wait_quiet();
        t = sized_read(port, 1, {line, 6'd0}, bytes, 0);
        run_txn(t);
        foreach (t.ops[j])
        if (t.ops[j].outcome != OUT_RD_HIT)
          tb_error($sformatf("latency read of resident line %09h did not hit", line));
        if (t.t_first - t.t_addr > worst) worst = t.t_first - t.t_addr;
        total += t.t_first - t.t_addr;
        samples++;
        wait_cycles(20);
      end
    end
    tb_note($sformatf(
            "unloaded read-hit latency of %0d B reads, AR handshake to first R beat: %0d cycles worst, %.1f mean over %0d reads",
            bytes,
            worst,
            real'(total) / samples,
            samples
            ));
    figure($sformatf("read_hit_latency_%0db", bytes), $sformatf("%0d", worst), "cycles", "<= 16");
    if (worst > 16)
      tb_error($sformatf("read-hit latency %0d cycles misses the target of 16", worst));
  endtask

  // MEMORY BANDWIDTH
  // Every port streams reads of new lines. A read limit of zero leaves the
  // number of open reads to the block.
  task automatic test_memory_bandwidth();
    longint start_beats;
    longint misses_before;
    longint reads_before;
    int window;
    int bytes;
    int max_open;
    int max_queued;
    int fixed;
    real bandwidth;
    real peak;
    bytes = knob("burst_bytes", 128);
    max_open = knob("max_open", 40);
    max_queued = knob("max_queued", 0);
    fixed = knob("latency", 0);
    wait_init();
    if (fixed > 0) set_latency(fixed, fixed);
    else set_latency(140, 160);
    window = 4000;
    misses_before = fetch_misses();
    reads_before = mem_reads;
    stream_stop = 0;
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            axi_txn open_list[$];
            int n;
            n = 0;
            while (!stream_stop) begin
              axi_txn t;
              if ((max_open > 0 && open_count(
                  open_list
                ) >= max_open) || (max_queued > 0 && ar_queue[p].size() >= max_queued)) begin
                @(posedge clk);
                continue;
              end
              t = sized_read(p, n % 16, {la_t'(34'h100000 + p * 8192 + n * ((bytes + 63) / 64)),
                                         6'd0}, bytes, 0);
              submit(t);
              open_list.push_back(t);
              n++;
              if (max_open == 0) void'(open_count(open_list));
            end
            wait_all(open_list);
            workers--;
          end
        join_none
      end
      begin
        wait_cycles(1000);
        start_beats = 0;
        for (int m = 0; m < NMEM; m++) start_beats += mem_r_beats[m];
        mem_rd_inflight_max = 0;
        mem_rd_inflight_total_max = 0;
        wait_cycles(window);
        bandwidth = 0;
        for (int m = 0; m < NMEM; m++) bandwidth += real'(mem_r_beats[m]);
        bandwidth = (bandwidth - real'(start_beats)) * BUS_BYTES / window;
        stream_stop = 1;
      end
    join
    wait_workers();
    wait_quiet();
    peak = real'(NMEM * BUS_BYTES);
    tb_note($sformatf(
            "memory read bandwidth with %0d B reads %.1f B/cycle of %.0f, up to %0d fills in flight per port and %0d in all, latency %0d-%0d",
            bytes,
            bandwidth,
            peak,
            mem_rd_inflight_max,
            mem_rd_inflight_total_max,
            mem_lat_min,
            mem_lat_max
            ));
    figure($sformatf("memory_read_bw_%0db", bytes), $sformatf("%.1f", bandwidth), "B/cycle",
           "none");
    if (bandwidth <= 0) tb_error("no memory read data in the window");
    if (bandwidth > peak) tb_error($sformatf("%.1f B/cycle exceeds the memory ports", bandwidth));
    if (mem_rd_inflight_total_max > NSLICES * NMSHR)
      tb_error($sformatf("%0d reads in flight exceeds the MSHRs", mem_rd_inflight_total_max));
    if (fetch_misses() - misses_before != mem_reads - reads_before) begin
      tb_error($sformatf(
               "%0d fetching misses in the trace against %0d memory reads",
               fetch_misses() - misses_before,
               mem_reads - reads_before
               ));
    end
  endtask

  // DESIGN REVIEW CASES
  // P2: exclusive write racing a write from another port, at every small offset
  task automatic test_excl_race();
    la_t line;
    int wins;
    wait_init();
    cover_start();
    wins = 0;
    for (int round = 0; round < 24; round++) begin
      axi_txn reserve;
      axi_txn excl;
      axi_txn other;
      line = make_line(round % NSLICES, 60 + round, 3);
      reserve = make_read(0, 9, {line, 6'd8}, 0, 3, 1, 0, 0, 1);
      run_txn(reserve);
      excl = make_write(0, 9, {line, 6'd8}, 0, 3, 1, 0, 0, 1);
      other = make_write(1, 4, {line, 6'(8 * (round % 3))}, 0, 3, 1, 0, 0);
      fork
        begin
          wait_cycles(round % 6);
          submit(other);
        end
        begin
          wait_cycles((round / 6) % 4);
          submit(excl);
        end
      join
      wait_txn(excl);
      wait_txn(other);
      if (excl.bresp == 1) wins++;
      run_txn(line_read(2 % NPORTS, 1, line, 0));
    end
    tb_note($sformatf("exclusive race: %0d of 24 exclusive writes succeeded", wins));
    wait_quiet();
    cover_need(OUT_EXCL_FAIL, "exclusive write lost the race");
  endtask

  // P2: the reserved line is evicted between the exclusive read and write
  task automatic test_excl_evict();
    la_t lines[$];
    axi_txn excl;
    wait_init();
    cover_start();
    slc_part_set(1, 16'h0001);
    slc_commit();
    set_lines(2 % NSLICES, 17, 3, 50, lines);
    run_txn(make_read(0, 9, {lines[0], 6'd16}, 0, 3, 1, 1, 0, 1));
    run_txn(line_read(1, 2, lines[1], 1));
    wait_quiet();
    if (find_way(get_set(2 % NSLICES, 17), lines[0]) >= 0)
      tb_error("reserved line was not evicted");
    excl = make_write(0, 9, {lines[0], 6'd16}, 0, 3, 1, 1, 0, 1);
    run_txn(excl);
    if (excl.bresp != 1)
      tb_error("exclusive write after eviction of the reserved line did not succeed");
    run_txn(make_read(0, 9, {lines[0], 6'd0}, 0, 3, 1, 1, 0, 1));
    run_txn(line_write(1, 3, lines[2], 1));
    run_txn(line_write(1, 3, lines[0], 0));
    excl = make_write(0, 9, {lines[0], 6'd0}, 0, 3, 1, 1, 0, 1);
    run_txn(excl);
    if (excl.bresp != 0) tb_error("exclusive write after another write to the line succeeded");
    wait_quiet();
    cover_need(OUT_EXCL_FAIL, "exclusive write after another write");
  endtask

  // O1: a miss evicts dirty Y and Y is read and written right behind it
  task automatic test_victim_reread();
    la_t lines[$];
    int slice;
    int set;
    wait_init();
    cover_start();
    set_latency(60, 150);
    slice = 3 % NSLICES;
    set = 900;
    set_lines(slice, set, 40, 1, lines);
    for (int i = 0; i < 16; i++) run_txn(line_write(i % NPORTS, 1, lines[i], 0));
    wait_quiet();
    for (int i = 16; i < 40; i++) begin
      set_state s;
      int way;
      la_t victim;
      axi_txn miss;
      axi_txn reread;
      axi_txn rewrite;
      s = get_set(slice, set);
      way = choose_victim(s, 16'hFFFF);
      victim = s.line[way];
      miss = line_read(0, 2, lines[i], 0);
      reread = line_read(1 % NPORTS, 3, victim, 0);
      rewrite = partial_write(NPORTS - 1, 4, victim, 8 * (i % 8), 8, 0);
      mem_hold_b = (i % 2 == 0);
      submit(miss);
      wait_cycles((i % 4 == 0) ? 0 : i);
      submit(reread);
      if (i % 3 == 0) submit(rewrite);
      else submit(line_write(NPORTS - 1, 4, lines[i-16], 0));
      wait_cycles(120);
      mem_hold_b = 0;
      wait_quiet();
    end
    check_counters();
    cover_need(OUT_RD_MISS, "miss evicting a dirty victim");
    cover_need(OUT_RD_FORWARD, "read of the victim forwarded from its write-back");
    cover_need(OUT_PARK, "op on the victim parked");
  endtask

  // O2: a stream of writes to a line while its fill is in flight and installing
  task automatic test_fill_write_stream();
    wait_init();
    cover_start();
    set_latency(100, 140);
    for (int round = 0; round < 6; round++) begin
      la_t line;
      axi_txn open_list[$];
      line = make_line(round % NSLICES, 200 + round, 7);
      open_list.push_back(partial_write(0, 1, line, 0, 8, 0));
      submit(open_list[0]);
      for (int n = 0; n < 40; n++) begin
        axi_txn t;
        if (n % 7 == 6) t = line_write(n % NPORTS, 2, line, 0);
        else t = partial_write(n % NPORTS, 2, line, 8 * (n % 8), 8, 0);
        submit(t);
        open_list.push_back(t);
        wait_cycles(urange(1, 6));
      end
      // Merges hold the install back, so more writes follow right after it
      while (mshr_open.exists(line)) @(posedge clk);
      for (int n = 0; n < 8; n++) begin
        axi_txn t;
        t = partial_write(n % NPORTS, 2, line, 8 * n, 8, 0);
        submit(t);
        open_list.push_back(t);
      end
      wait_all(open_list);
      run_txn(line_read(0, 3, line, 0));
    end
    wait_quiet();
    check_counters();
    cover_need(OUT_WR_MISS_PARTIAL, "partial write miss");
    cover_need(OUT_WR_MERGE, "write merged into the open fetch");
    cover_need(OUT_WR_HIT, "write after the install");
  endtask

  // Misses that hold every MSHR of one slice until memory answers
  task automatic fill_mshrs(int slice, int count, ref axi_txn list[$]);
    for (int i = 0; i < count; i++) begin
      axi_txn t;
      t = line_read(1 % NPORTS, 20 + (i % 8), make_line(slice, 400 + i, 11), 0);
      submit(t);
      list.push_back(t);
    end
  endtask

  // O3: with the MSHRs exhausted, a parked partial write is followed by a full-line write of the same ID
  task automatic test_park_order();
    wait_init();
    cover_start();
    for (int round = 0; round < 4; round++) begin
      axi_txn blockers[$];
      axi_txn first;
      axi_txn second;
      axi_txn fixed;
      la_t line;
      set_latency(300, 320);
      fill_mshrs(round % NSLICES, 28, blockers);
      wait_cycles(60);
      line = make_line(round % NSLICES, 30 + round, 4);
      first = partial_write(0, 7, line, 16, 8, 0);
      second = line_write(0, 7, line, 0);
      submit(first);
      submit(second);
      fixed = make_write(0, 7, {line, 6'd8}, 3, 3, 0, 0, 0, 0, 1);
      submit(fixed);
      wait_all(blockers);
      wait_txn(first);
      wait_txn(second);
      wait_txn(fixed);
      set_latency(20, 40);
      run_txn(line_read(2 % NPORTS, 1, line, 0));
      wait_quiet();
    end
    check_counters();
    cover_need(OUT_PARK, "write parked with every MSHR busy");
  endtask

  // L2: the replay queue fills while every MSHR is busy, and hits keep flowing until it is full
  task automatic test_replay_fill();
    axi_txn blockers[$];
    la_t resident[$];
    longint worst;
    int slice;
    wait_init();
    cover_start();
    slice = 1 % NSLICES;
    set_lines(slice, 700, 8, 60, resident);
    foreach (resident[i]) run_txn(line_read(0, 0, resident[i], 0));
    wait_quiet();
    set_latency(400, 420);
    fill_mshrs(slice, 24 + 8, blockers);
    wait_cycles(100);
    worst = 0;
    foreach (resident[i]) begin
      axi_txn t;
      t = line_read(0, 1, resident[i], 0);
      run_txn(t);
      if (t.t_done - t.t_addr > worst) worst = t.t_done - t.t_addr;
    end
    tb_note($sformatf("hits behind parked misses took at most %0d cycles", worst));
    if (worst > 200) tb_error("hits waited behind parked misses");
    for (int i = 0; i < 40; i++) begin
      axi_txn t;
      t = line_read(i % NPORTS, 30 + (i % 4), make_line(slice, 600 + i, 13), 0);
      submit(t);
      blockers.push_back(t);
    end
    wait_all(blockers);
    set_latency(20, 40);
    wait_quiet();
    check_counters();
    cover_need(OUT_PARK, "misses parked with every MSHR busy");
  endtask

  // L3: fills answered with an error, with and without merged partial writes
  task automatic test_fill_error();
    wait_init();
    cover_start();
    set_latency(80, 100);
    for (int round = 0; round < 4; round++) begin
      la_t merged;
      la_t plain;
      axi_txn first;
      axi_txn second;
      merged = make_line(round % NSLICES, 100 + round, 21);
      plain = make_line(round % NSLICES, 120 + round, 21);
      forced_rd_err[merged] = (round % 2) ? 3 : 2;
      forced_rd_err[plain] = (round % 2) ? 2 : 3;
      first = partial_write(0, 1, merged, 0, 4, 0);
      second = partial_write(1 % NPORTS, 1, merged, 8, 8, 0);
      submit(first);
      submit(second);
      run_txn(line_read(2 % NPORTS, 2, plain, 0));
      wait_txn(first);
      wait_txn(second);
      wait_quiet();
      run_txn(line_read(0, 3, merged, 0));
      run_txn(line_read(0, 3, plain, 0));
      run_txn(line_read(0, 3, plain, 0));
    end
    wait_quiet();
    check_counters();
    cover_need(OUT_INSTALL_DROP, "failed fill dropped");
    cover_need(OUT_WR_MERGE, "write merged into a fetch that fails");
  endtask

  // L7: a dirty line's write-back is answered with an error
  task automatic test_wb_error();
    la_t lines[$];
    longint answered;
    wait_init();
    slc_part_set(1, 16'h0001);
    slc_commit();
    set_lines(0, 33, 2, 70, lines);
    run_txn(line_write(0, 1, lines[0], 1));
    forced_wr_err[lines[0]] = 2;
    run_txn(line_read(0, 1, lines[1], 1));
    wait_quiet();
    answered = cycle;
    wait_cycles(100);
    if (!irq) tb_error("no interrupt after a write-back was answered SLVERR");
    run_txn(line_read(0, 1, lines[0], 1));
    wait_quiet();
  endtask

  // L8: partition commits land during a miss stream
  task automatic test_commit_stream();
    la_t pool[$];
    logic [31:0] value;
    wait_init();
    for (int slice = 0; slice < NSLICES; slice++) set_lines(slice, 800, 40, 1, pool);
    commits_stop = 0;
    fork
      begin
        fork
          cpu_traffic(0, 400, pool, 1, 8);
          cpu_traffic(1 % NPORTS, 400, pool, 2, 8);
        join
        commits_stop = 1;
      end
      begin
        int step;
        step = 0;
        while (!commits_stop) begin
          slc_part_set(1, (step % 2) ? 16'h000F : 16'h00FF);
          slc_part_set(2, (step % 3 == 0) ? 16'hFF00 : 16'hF000);
          slc_commit();
          step++;
          wait_cycles(urange(0, 30));
        end
      end
    join
    wait_quiet();
    apb_read(REG_VERSION, value);
    if (int'(value[7:0]) != version)
      tb_error($sformatf("VERSION reads %0d, %0d commits made", value[7:0], version));
    check_counters();
  endtask

  // ORDERING COUNTEREXAMPLES
  // Slice 0: A and B in set 5 (tags 1 and 2), C in set 6 (tag 1); port 0 uses
  // partition 1 (way 0) and port 1 partition 2 (ways 0-1).
  la_t ord_a;
  la_t ord_b;
  la_t ord_c;

  task automatic ord_setup();
    wait_init();
    ord_a = make_line(0, 5, 1);
    ord_b = make_line(0, 5, 2);
    ord_c = make_line(0, 6, 1);
    slc_part_set(1, 16'h0001);
    slc_part_set(2, 16'h0003);
    slc_commit();
  endtask

  task automatic test_ord_o1();
    axi_txn around;
    axi_txn read;
    ord_setup();
    cover_start();
    set_latency(20, 30);
    // The read may reach the slice before or after the write-around, so the
    // issue gap is swept and each round uses a fresh line of set 5.
    for (int gap = 0; gap < 8; gap++) begin
      la_t line;
      line = make_line(0, 5, 10 + gap);
      mem_hold_b = 1;
      around = partial_write(0, 1, line, 0, 4, 1, 2);
      read = line_read(1, 1, line, 2);
      submit(around);
      while (around.t_addr < 0) @(posedge clk);
      wait_cycles(gap);
      submit(read);
      wait_cycles(200);
      mem_hold_b = 0;
      wait_txn(read);
      wait_quiet();
    end
    // Dirty victim evicted by a miss and read right behind it
    for (int gap = 0; gap < 8; gap++) begin
      run_txn(line_write(0, 1, ord_a, 1));
      wait_quiet();
      mem_hold_b = 1;
      submit(line_read(0, 2, ord_b, 1));
      wait_cycles(gap);
      read = line_read(1, 2, ord_a, 2);
      submit(read);
      wait_cycles(200);
      mem_hold_b = 0;
      wait_txn(read);
      wait_quiet();
      run_txn(line_read(0, 3, ord_a, 1));
      run_txn(line_read(1, 3, ord_b, 2));
      wait_quiet();
    end
    cover_need(OUT_PARK, "read parked on a pending write-back");
    cover_need(OUT_WR_AROUND, "no-allocate write miss");
  endtask

  task automatic test_ord_o2();
    ord_setup();
    cover_start();
    set_latency(100, 100);
    for (int delay = 0; delay < 32; delay++) begin
      la_t line;
      axi_txn first;
      axi_txn write;
      line = make_line(0, 5, 1 + delay);
      first = line_read(0, 1, line, 1);
      write = partial_write(1, 2, line, 0, 8, 2);
      submit(first);
      while (first.t_addr < 0) @(posedge clk);
      wait_cycles(96 + delay);
      submit(write);
      run_txn(line_read(1, 2, line, 2));
      wait_quiet();
    end
    cover_need(OUT_RD_MISS, "read miss");
    cover_need(OUT_WR_HIT, "write after the install takes the hit path");
  endtask

  task automatic test_ord_o3();
    axi_txn blockers[$];
    axi_txn first;
    axi_txn second;
    axi_txn read;
    ord_setup();
    cover_start();
    set_latency(20, 30);
    mem_hold_r = 1;
    submit(line_read(0, 1, ord_a, 1, 2));
    wait_cycles(20);
    first = partial_write(0, 2, ord_a, 0, 8, 1);
    read = line_read(1, 3, ord_a, 2);
    submit(first);
    submit(read);
    wait_cycles(100);
    mem_hold_r = 0;
    wait_txn(read);
    wait_quiet();
    // Second stimulus: every MSHR held by partial write misses of other sets
    mem_hold_r = 1;
    for (int i = 0; i < 24; i++) begin
      axi_txn t;
      t = partial_write(2 % NPORTS, 1 + i % 4, make_line(0, 100 + i, 3), 8, 8, 0);
      submit(t);
      blockers.push_back(t);
    end
    wait_cycles(100);
    first = partial_write(0, 5, ord_c, 16, 8, 1);
    second = line_write(0, 5, ord_c, 1);
    submit(first);
    submit(second);
    wait_cycles(100);
    mem_hold_r = 0;
    wait_all(blockers);
    wait_txn(second);
    run_txn(line_read(1, 3, ord_c, 2));
    wait_quiet();
    cover_need(OUT_PARK, "write parked on an MSHR with a read target");
    cover_need(OUT_WR_MISS_PARTIAL, "partial write misses hold the MSHRs");
  endtask

  task automatic test_ord_l2();
    axi_txn open_list[$];
    axi_txn read_a;
    axi_txn read_c;
    ord_setup();
    cover_start();
    set_latency(20, 30);
    mem_hold_b = 1;
    for (int i = 0; i < 16; i++) begin
      axi_txn t;
      t = partial_write(0, 1, make_line(0, 200 + i, 1), 0, 8, 1, 2);
      submit(t);
      open_list.push_back(t);
    end
    wait_cycles(100);
    open_list.push_back(partial_write(0, 1, ord_a, 0, 8, 1, 2));
    open_list.push_back(partial_write(0, 1, ord_c, 0, 8, 1, 2));
    // Ports other than port 1 carry the further parked writes, because each port
    // has only a few write credits per slice.
    for (int i = 0; i < 14; i++) begin
      int port;
      port = (NPORTS == 4) ? ((i % 3 == 0) ? 0 : 1 + i % 3) : 0;
      open_list.push_back(partial_write(port, 2 + i % 4, make_line(0, 300 + i, 1), 0, 8, 1, 2));
    end
    foreach (open_list[i]) if (open_list[i].t_submit < 0) submit(open_list[i]);
    wait_cycles(100);
    read_a = line_read(1, 4, ord_a, 2);
    read_c = line_read(1, 5, ord_c, 2);
    submit(read_a);
    submit(read_c);
    wait_cycles(200);
    mem_newest_first = 1;
    mem_hold_b = 0;
    wait_all(open_list);
    wait_txn(read_a);
    wait_txn(read_c);
    mem_newest_first = 0;
    wait_quiet();
    cover_need(OUT_PARK, "writes parked for a write-back entry");
    cover_need(OUT_WR_AROUND, "write-arounds take the write-back entries");
  endtask

  // TEST SELECTION
  // Each test runs from its own initial block, so Verilator builds one coroutine
  // per test instead of inlining every test into a single huge function.
  localparam string TEST_NAMES = "smoke smoke_basic smoke_random wrap_split random_mix random_clean one_set reset paper_fig1 isolation hit_bandwidth beat_mask_bandwidth hit_latency memory_bandwidth excl_race excl_evict victim_reread fill_write_stream park_order replay_fill fill_error wb_error commit_stream ord_o1 ord_o2 ord_o3 ord_l2";

  `TB_TEST(smoke)
  `TB_TEST(smoke_basic)
  `TB_TEST(smoke_random)
  `TB_TEST(wrap_split)
  `TB_TEST(random_mix)
  `TB_TEST(random_clean)
  `TB_TEST(one_set)
  `TB_TEST(reset)
  `TB_TEST(paper_fig1)
  `TB_TEST(isolation)
  `TB_TEST(hit_bandwidth)
  `TB_TEST(beat_mask_bandwidth)
  `TB_TEST(hit_latency)
  `TB_TEST(memory_bandwidth)
  `TB_TEST(excl_race)
  `TB_TEST(excl_evict)
  `TB_TEST(victim_reread)
  `TB_TEST(fill_write_stream)
  `TB_TEST(park_order)
  `TB_TEST(replay_fill)
  `TB_TEST(fill_error)
  `TB_TEST(wb_error)
  `TB_TEST(commit_stream)
  `TB_TEST(ord_o1)
  `TB_TEST(ord_o2)
  `TB_TEST(ord_o3)
  `TB_TEST(ord_l2)
