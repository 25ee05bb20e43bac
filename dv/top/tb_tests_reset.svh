  // HIT AFTER WRITE AND RESET RELEASE TESTS
  localparam string RESET_TEST_NAMES = "hit_write_alternate reset_first_cycle";

  // Rising edges after rst_ni rises during which the registers are still in
  // reset: the two synchronizer flops and the two stages of the reset tree.
  localparam int RESET_STAGES = 4;

  // HIT AFTER WRITE
  function automatic axi_txn alternate_read(int port, int id, la_t line);
    int size;
    int offset;
    int form;
    form = urange(0, 3);
    case (form)
      0: return line_read(port, id, line, 0);
      1: return make_read(port, id, {line, 6'(urange(0, MEM_BEATS - 1) * BUS_BYTES)}, 0, BUS_SIZE, 1, 0, 0);
      2: begin
        size = urange(0, 3);
        offset = urange(0, 63) & ~((1 << size) - 1);
        return make_read(port, id, {line, 6'(offset)}, 0, size, 1, 0, 0);
      end
      default: begin
        offset = urange(0, MEM_BEATS - 1) * BUS_BYTES;
        return make_read(port, id, {line, 6'(offset)}, MEM_BEATS - 1, BUS_SIZE, 2, 0, 0);
      end
    endcase
  endfunction

  // Full-line, sparse-strobe line and one-beat writes
  function automatic axi_txn alternate_write(int port, int id, la_t line, bit one_beat = 0);
    int size;
    int offset;
    int kind;
    kind = one_beat ? 2 : urange(0, 2);
    case (kind)
      0: return line_write(port, id, line, 0);
      1: return make_write(port, id, {line, 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, 0, 0, 0, 1);
      default: begin
        size = urange(0, BUS_SIZE);
        offset = urange(0, 63) & ~((1 << size) - 1);
        return make_write(port, id, {line, 6'(offset)}, 0, size, 1, 0, 0, 0, chance(40));
      end
    endcase
  endfunction

  // Every op of the run must hit, or the reads were not the unloaded hits the test is about
  function automatic void need_hits(axi_txn txns[$]);
    int misses_seen;
    misses_seen = 0;
    foreach (txns[i]) begin
      foreach (txns[i].ops[j]) begin
        line_op op;
        op = txns[i].ops[j];
        if (op.outcome == (op.write ? OUT_WR_HIT : OUT_RD_HIT)) continue;
        misses_seen++;
        if (misses_seen <= 3)
          tb_error($sformatf(
                   "%s of resident line %09h on port %0d committed as outcome %0d, not a hit",
                   op.write ? "write" : "read",
                   op.line,
                   op.port,
                   op.outcome
                   ));
      end
    end
  endfunction

  function automatic longint commit_key(longint commit_cycle, la_t line);
    return (commit_cycle << 34) | longint'(line);
  endfunction

  // Reads that committed a few cycles after or before a write to their line
  task automatic hazard_report(axi_txn txns[$]);
    bit write_at[longint];
    int after_write[8];
    int before_write[8];
    string after_text;
    string before_text;
    int close;
    foreach (txns[i]) begin
      foreach (txns[i].ops[j]) begin
        line_op op;
        op = txns[i].ops[j];
        if (op.write) write_at[commit_key(op.commit_cycle, op.line)] = 1;
      end
    end
    foreach (after_write[d]) begin
      after_write[d] = 0;
      before_write[d] = 0;
    end
    foreach (txns[i]) begin
      foreach (txns[i].ops[j]) begin
        line_op op;
        op = txns[i].ops[j];
        if (op.write) continue;
        for (int d = 1; d <= 8; d++) begin
          if (write_at.exists(commit_key(op.commit_cycle - d, op.line))) after_write[d-1]++;
          if (write_at.exists(commit_key(op.commit_cycle + d, op.line))) before_write[d-1]++;
        end
      end
    end
    after_text = "";
    before_text = "";
    close = 0;
    foreach (after_write[d]) begin
      after_text = {after_text, $sformatf(" %0d", after_write[d])};
      before_text = {before_text, $sformatf(" %0d", before_write[d])};
      close += after_write[d];
    end
    tb_note($sformatf("reads committed 1 to 8 cycles after a write to their line:%s", after_text));
    tb_note($sformatf("reads committed 1 to 8 cycles before a write to their line:%s", before_text
            ));
    if (close == 0)
      tb_error(
        "cover point not reached: no read committed within 8 cycles after a write to its line");
  endtask

  task automatic test_hit_write_alternate();
    la_t lines[$];
    axi_txn all[$];
    axi_txn open_list[$];
    int slice;
    int set;
    int ports[2];
    int count;
    int rounds;
    int next_cycle;
    watchdog_limit = cycle + 300000;
    count = knob("count", 3000);
    rounds = knob("rounds", 300);
    wait_init();

    // Two lines of one set and one line of another set in the same data bank
    slice = urange(0, NSLICES - 1);
    set = urange(0, NSETS - 5);
    lines.push_back(make_line(slice, set, 40));
    lines.push_back(make_line(slice, set, 41));
    lines.push_back(make_line(slice, set + 4, 40));
    foreach (lines[i]) run_txn(line_read(i % NPORTS, 0, lines[i], 0));
    wait_quiet();
    ports[0] = urange(0, NPORTS - 1);
    ports[1] = (ports[0] + urange(1, NPORTS - 1)) % NPORTS;
    cover_start();

    // Reads and writes in turn with idle gaps
    for (int n = 0; n < count; n++) begin
      axi_txn t;
      la_t line;
      int port;
      int pick;
      while (open_count(open_list) >= 4) @(posedge clk);
      pick = urange(0, 9);
      line = lines[(pick < 6) ? 0 : ((pick < 8) ? 1 : 2)];
      port = ports[urange(0, 1)];
      if (n % 2 == 0) t = alternate_read(port, urange(0, 3), line);
      else t = alternate_write(port, 4 + urange(0, 3), line);
      submit(t);
      all.push_back(t);
      open_list.push_back(t);
      wait_cycles(chance(40) ? urange(0, 2) : urange(3, 20));
    end
    wait_all(open_list);

    // Back-to-back reads of one line, a write, then a read one cycle behind it
    next_cycle = 0;
    for (int r = 0; r < rounds; r++) begin
      axi_txn reads[$];
      axi_txn write;
      axi_txn last;
      la_t line;
      int burst;
      int write_port;
      int read_port;
      line = lines[urange(0, 1)];
      burst = urange(2, 4);
      read_port = ports[urange(0, 1)];
      write_port = chance(50) ? read_port : ports[urange(0, 1)];
      for (int k = 0; k < burst; k++) begin
        reads.push_back(alternate_read(read_port, urange(0, 3), line));
        submit(reads[$]);
      end
      wait_cycles(burst - 1);
      write = alternate_write(write_port, 4 + urange(0, 3), line, chance(70));
      submit(write);
      wait_cycles(1);
      last = alternate_read(chance(50) ? read_port : ports[urange(0, 1)], urange(0, 3), line);
      submit(last);
      wait_all(reads);
      wait_txn(write);
      wait_txn(last);
      if (last.t_addr == write.t_addr + 1) next_cycle++;
      foreach (reads[k]) all.push_back(reads[k]);
      all.push_back(write);
      all.push_back(last);
      wait_cycles(urange(5, 20));
    end

    tb_note($sformatf(
            "%0d reads and writes, %0d final reads accepted one cycle after their write",
            all.size(),
            next_cycle
            ));
    if (next_cycle == 0)
      tb_error("cover point not reached: no read was accepted in the cycle after the write's AW");
    need_hits(all);
    hazard_report(all);
    wait_quiet();
    check_counters();
  endtask

  // RESET RELEASE
  // Levels are sampled at each rising edge. Edge 1 is the first rising edge
  // after rst_ni rises.
  bit release_watch;
  longint release_edges;
  longint first_pready_edge;
  longint first_arready_edge;

  task automatic watch_release();
    bit pready_seen;
    bit ready_seen;
    bit response_seen;
    release_edges = 0;
    first_pready_edge = -1;
    first_arready_edge = -1;
    pready_seen = 0;
    ready_seen = 0;
    response_seen = 0;
    while (release_watch) begin
      bit pready_level;
      logic [NPORTS-1:0] ar_level;
      logic [NPORTS-1:0] aw_level;
      logic [NPORTS-1:0] w_level;
      logic [NPORTS-1:0] response_level;
      @(posedge clk);
      release_edges++;
      pready_level = pready;
      ar_level = s_arready;
      aw_level = s_awready;
      w_level = s_wready;
      response_level = s_rvalid | s_bvalid;
      if (pready_level && first_pready_edge < 0) first_pready_edge = release_edges;
      if (|ar_level && first_arready_edge < 0) first_arready_edge = release_edges;
      if (pready_level && release_edges <= RESET_STAGES && !pready_seen) begin
        pready_seen = 1;
        tb_error($sformatf(
                 "PREADY high at rising edge %0d after rst_ni rose, while the registers are in reset",
                 release_edges
                 ));
      end

      // The records of this edge have reached the model by the falling edge
      @(negedge clk);
      if (init_complete()) continue;
      if ((|ar_level || |aw_level || |w_level) && !ready_seen) begin
        ready_seen = 1;
        tb_error($sformatf(
                 "ARREADY %b AWREADY %b WREADY %b at rising edge %0d after rst_ni rose, before every slice finished its initialization",
                 ar_level,
                 aw_level,
                 w_level,
                 release_edges
                 ));
      end
      if (|response_level && !response_seen) begin
        response_seen = 1;
        tb_error($sformatf(
                 "RVALID or BVALID high on ports %b at rising edge %0d after rst_ni rose, before initialization finished",
                 response_level,
                 release_edges
                 ));
      end
    end
  endtask

  // One APB transfer that gives up after a number of cycles without PREADY
  task automatic apb_bounded(bit write, logic [11:0] addr, logic [31:0] wdata,
                             output logic [31:0] rdata, output bit slverr);
    int waited;
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? 4'hF : 4'h0;
    @(posedge clk);
    penable <= 1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!pready && waited < 3000);
    if (!pready) tb_error($sformatf("APB access to %03h got no PREADY in 3000 cycles", addr));
    rdata = prdata;
    slverr = pslverr;
    psel <= 0;
    penable <= 0;
  endtask

  // Value a PART_CFGn write reads back as; slc2 keeps its reset decay and epoch fields
  function automatic logic [31:0] part_cfg_value(logic [15:0] ways, int epoch_log2, bit decay);
    if (!HAS_DECAY) return {8'h0C, 7'b0, 1'b0, ways};
    return {3'b000, 5'(epoch_log2), 7'b0, decay, ways};
  endfunction

  task automatic check_part_cfg(int part, logic [31:0] expected, string when);
    logic [31:0] value;
    bit slverr;
    apb_bounded(0, REG_PART_CFG + 12'(4 * part), '0, value, slverr);
    if (slverr || value != expected)
      tb_error($sformatf(
               "PART_CFG%0d reads %08h (PSLVERR %0d) %s, expected %08h",
               part,
               value,
               slverr,
               when,
               expected
               ));
  endtask

  // Reset in traffic at a random edge, then AXI and APB accesses from the first cycle
  task automatic reset_round(int round, output longint pready_edge, output longint arready_edge);
    la_t pool[$];
    la_t read_line;
    la_t write_line;
    line_val_t dirty_value;
    axi_txn read;
    axi_txn write;
    axi_txn check;
    logic [31:0] value;
    logic [31:0] written;
    logic [15:0] ways;
    logic [511:0] data;
    logic [511:0] expected;
    logic [63:0] mask;
    bit slverr;
    bit pready_in_reset;
    int port;
    int part;
    int epoch_log2;
    bit decay;
    int hold;
    string edge_name;

    // Traffic of every port over sets that evict, and two quiet lines
    for (int slice = 0; slice < NSLICES; slice++) set_lines(slice, 600 + round, 20, 1, pool);
    port = urange(0, NPORTS - 1);
    read_line = make_line(urange(0, NSLICES - 1), 900 + round, 70);
    write_line = make_line(urange(0, NSLICES - 1), 910 + round, 70);
    run_txn(line_write(port, 5, read_line, 0));
    dirty_value = image_get(read_line);
    if (dirty_value.data == mem_get(read_line).data)
      tb_error("cover point not reached: the line read after the reset is not dirty in the cache");
    part = urange(1, 15);
    slc_part_set(part, 16'h00F0, 14, 1);
    set_latency(20, 120);
    set_backpressure(10);
    fork
      begin
        for (int p = 0; p < NPORTS; p++) begin
          automatic int traffic_port = p;
          fork
            cpu_traffic(traffic_port, 100000, pool, 0, 8);
          join_none
        end
        wait_cycles(urange(200, 3000));
        disable fork;
      end
    join
    if (mshr_open.size() == 0 && mem_jobs == 0)
      tb_error("cover point not reached: no fetch was open when the reset was asserted");

    // The bench clock has no time step between its edges, so the reset falls
    // either just after a rising edge or at a falling edge.
    if (chance(50)) begin
      edge_name = "rising";
      @(posedge clk);
    end else begin
      edge_name = "falling";
      @(negedge clk);
    end
    rst_n <= 0;
    in_reset = 1;
    pready_in_reset = 0;
    hold = urange(5, 10);
    for (int c = 0; c < hold; c++) begin
      @(posedge clk);
      if (pready) pready_in_reset = 1;
      if (|s_rvalid || |s_bvalid) tb_error("RVALID or BVALID high while rst_ni is low");
      if (c == 3) begin
        reset_model();
        mem_rd_busy.delete();
        mem_wr_busy.delete();
      end
    end
    if (pready_in_reset) tb_error("PREADY high while rst_ni is low");

    // Release in mid-cycle, with every access ready for the first rising edge
    set_backpressure(0);
    read = line_read(port, 3, read_line, 0);
    write = line_write(port, 6, write_line, 0);
    ways = 16'($urandom);
    epoch_log2 = urange(12, 26);
    decay = chance(50);
    written = {3'b000, 5'(epoch_log2), 7'b0, decay, ways};
    @(negedge clk);
    rst_n <= 1;
    in_reset = 0;
    last_progress = cycle;
    submit(read);
    submit(write);
    release_watch = 1;
    fork
      watch_release();
    join_none
    if (round % 2 == 0) begin
      apb_bounded(0, REG_ID, '0, value, slverr);
      if (slverr || value != 32'h534C4301)
        tb_error($sformatf("ID reads %08h (PSLVERR %0d) after the reset", value, slverr));
      check_part_cfg(part, 32'h0C00FFFF, "after the reset");
      apb_bounded(1, REG_PART_CFG + 12'(4 * part), written, value, slverr);
    end else begin
      apb_bounded(1, REG_PART_CFG + 12'(4 * part), written, value, slverr);
    end
    if (slverr) tb_error($sformatf("PART_CFG%0d write after the reset answered PSLVERR", part));
    shadow_ways[part] = ways;
    shadow_part(part, HAS_DECAY ? decay : 0, HAS_DECAY ? epoch_log2 : 12);
    check_part_cfg(part, part_cfg_value(ways, epoch_log2, decay), "after its write");
    if (round % 2 != 0) begin
      apb_bounded(0, REG_ID, '0, value, slverr);
      if (slverr || value != 32'h534C4301)
        tb_error($sformatf("ID reads %08h (PSLVERR %0d) after the reset", value, slverr));
    end
    apb_bounded(0, REG_STATUS, '0, value, slverr);
    if (value[1] && !init_complete())
      tb_error("STATUS.INIT_DONE set before every slice traced its initialization");

    // AXI accesses of the first cycle
    begin
      longint start;
      start = cycle;
      while (!(read.done && write.done) && cycle - start < 20000) @(posedge clk);
    end
    release_watch = 0;
    if (!read.done || !write.done) begin
      tb_error("AXI accesses presented in the first cycle after the reset never finished");
      return;
    end
    if (read.aborted || write.aborted)
      tb_error("AXI accesses presented in the first cycle after the reset were aborted");
    foreach (read.rresp[i])
      if (read.rresp[i] != 0)
        tb_error($sformatf("read after the reset beat %0d RRESP %0d", i, read.rresp[i]));
    read_bytes(read, read_line, data, mask);
    if (mask != '1 || data != mem_get(read_line).data)
      tb_error($sformatf(
               "read of line %09h after the reset does not return the memory contents", read_line));
    if (write.bresp != 0) tb_error($sformatf("write after the reset BRESP %0d", write.bresp));
    check = line_read(port, 7, write_line, 0);
    run_txn(check);
    read_bytes(check, write_line, data, mask);
    for (int beat = 0; beat < MEM_BEATS; beat++) expected[beat*DATA_W+:DATA_W] = write.wdata[beat];
    if (data != expected)
      tb_error($sformatf("line %09h written after the reset reads back other data", write_line));
    pready_edge = first_pready_edge;
    arready_edge = first_arready_edge;
    tb_note($sformatf(
            "round %0d: reset asserted at a %s edge and held %0d cycles, first PREADY at rising edge %0d after the release, first ARREADY at %0d",
            round,
            edge_name,
            hold,
            pready_edge,
            arready_edge
            ));
  endtask

  task automatic test_reset_first_cycle();
    longint pready_worst;
    longint arready_worst;
    int rounds;
    rounds = knob("rounds", 2);
    watchdog_limit = cycle + 20000 + rounds * 30000;
    wait_init();
    pready_worst = -1;
    arready_worst = -1;
    for (int round = 0; round < rounds; round++) begin
      longint pready_edge;
      longint arready_edge;
      reset_round(round, pready_edge, arready_edge);
      if (pready_edge > pready_worst) pready_worst = pready_edge;
      if (arready_edge > arready_worst) arready_worst = arready_edge;
      wait_init();
    end
    figure("reset_release_to_pready", $sformatf("%0d", pready_worst), "cycles", "none");
    figure("reset_release_to_arready", $sformatf("%0d", arready_worst), "cycles", "none");

    // Traffic after the last reset
    begin
      la_t pool[$];
      set_backpressure(20);
      for (int set = 0; set < 4; set++) set_lines(set % NSLICES, 40 + set, 20, 1, pool);
      for (int port = 0; port < NPORTS; port++) spawn_cpu(port, 150, pool, 0, 8);
      wait_workers();
    end
    wait_quiet();
    check_counters();
  endtask

  `TB_TEST(hit_write_alternate)
  `TB_TEST(reset_first_cycle)
