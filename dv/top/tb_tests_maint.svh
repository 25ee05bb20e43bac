  // FLUSH AND ERROR TESTS
  localparam string MAINT_TEST_NAMES = "flush_shrink_inflight flush_r1_victim flush_r1_around flush_wb_pending_read flush_range flush_way flush_refused err_log";

  // SHARED STEPS
  task automatic wait_committed(axi_txn list[$]);
    foreach (list[i]) begin
      while (list[i].ops.size() == 0 || list[i].t_addr < 0) @(posedge clk);
      foreach (list[i].ops[j]) while (!list[i].ops[j].committed) @(posedge clk);
    end
  endtask

  task automatic check_flush_status(bit busy, bit done, bit refused, string when);
    logic [31:0] value;
    slc_flush_status(value);
    if (value[0] != busy || value[1] != done || value[2] != refused) begin
      tb_error($sformatf(
               "FLUSH_STATUS reads busy %0d done %0d refused %0d %s, expected %0d %0d %0d",
               value[0],
               value[1],
               value[2],
               when,
               busy,
               done,
               refused
               ));
    end
  endtask

  task automatic clear_flush_status();
    apb_write(REG_FLUSH_STATUS, 32'h6);
  endtask

  task automatic check_occupancy(int part, longint expected);
    longint count;
    slc_occupancy(part, count);
    if (count != expected || occ[part] != expected) begin
      tb_error($sformatf(
               "partition %0d occupancy reads %0d, model %0d, expected %0d",
               part,
               count,
               occ[part],
               expected
               ));
    end
  endtask

  // MASK SHRINK AND FLUSH WITH FILLS IN FLIGHT
  task automatic test_flush_shrink_inflight();
    la_t resident[$];
    la_t fresh[$];
    axi_txn misses[$];
    wait_init();
    cover_start();
    slc_part_set(1, 16'h00FF);
    slc_commit();
    for (int slice = 0; slice < NSLICES; slice++) begin
      set_lines(slice, 70, 6, 1, resident);
      set_lines(slice, 71, 12, 1, fresh);
    end
    foreach (resident[i]) begin
      if (i % 3 == 0) submit(line_read(i % NPORTS, 1, resident[i], 1));
      else if (i % 3 == 1) submit(line_write(i % NPORTS, 1, resident[i], 1));
      else submit(partial_write(i % NPORTS, 1, resident[i], 8 * (i % 8), 8, 1));
    end
    wait_quiet();

    // Fills of partition 1 in flight when the mask shrinks and the flush starts
    set_latency(300, 400);
    foreach (fresh[i]) begin
      axi_txn t;
      t = (i % 2 == 0) ? line_read(i % NPORTS, 2 + i % 4, fresh[i], 1) :
        partial_write(i % NPORTS, 2 + i % 4, fresh[i], 16, 8, 1);
      submit(t);
      misses.push_back(t);
    end
    wait_committed(misses);
    slc_part_set(1, 16'h000F);
    slc_commit();
    slc_flush(PARTID, CLEAN_INV, 1);
    wait_all(misses);
    slc_wait_idle();
    set_latency(20, 40);
    check_flush_status(0, 1, 0, "after the flush");
    if (model_lines_of(1) != 0)
      tb_error($sformatf("partition 1 still holds %0d lines in the model", model_lines_of(1)));
    check_occupancy(1, 0);
    foreach (resident[i]) begin
      string why;
      if (!memory_holds_image(resident[i], why))
        tb_error($sformatf("memory lost a write to line %09h: %s", resident[i], why));
    end
    foreach (fresh[i]) begin
      string why;
      if (!memory_holds_image(fresh[i], why))
        tb_error($sformatf("memory lost a write to line %09h: %s", fresh[i], why));
    end

    // Later misses of partition 1 stay in_range the smaller mask
    foreach (fresh[i]) if (i < 8) submit(line_read(i % NPORTS, 1, fresh[i], 1));
    wait_quiet();
    clear_flush_status();
    cover_need(OUT_FLUSH_INV, "flush removed lines");
    check_counters();
  endtask

  // R1 WITH A VICTIM WRITE-BACK
  // Partition 1 owns way 0 only, so each miss evicts the dirty line before it.
  task automatic flush_behind_pending(bit around);
    axi_txn single[$];
    for (int round = 0; round < 4; round++) begin
      la_t lines[$];
      axi_txn first;
      axi_txn second;
      logic [31:0] value;
      int slice;
      slice = (round * 3) % NSLICES;
      set_lines(slice, 90 + round, 2, 5, lines);
      if (!around) begin
        run_txn(line_write(0, 1, lines[0], 1));
        wait_quiet();
      end
      mem_hold_b = 1;
      if (around) first = partial_write(0, 1, lines[0], 8, 8, 1, 2);
      else first = line_read(0, 1, lines[1], 1);
      submit(first);
      single.delete();
      single.push_back(first);
      wait_committed(single);
      wait_cycles(round * 20);
      slc_flush(PARTID, CLEAN_INV, 1);
      wait_cycles(400);
      slc_flush_status(value);
      if (!value[0])
        tb_error($sformatf(
                 "flush reported done while the %s of line %09h waits for its B response",
                 around ? "write-around" : "write-back",
                 lines[0]
                 ));
      mem_hold_b = 0;
      slc_wait_idle();
      wait_quiet();
      begin
        string why;
        if (!memory_holds_image(lines[0], why))
          tb_error($sformatf("memory does not hold line %09h after the flush: %s", lines[0], why));
      end
      clear_flush_status();
    end
  endtask

  task automatic test_flush_r1_victim();
    wait_init();
    cover_start();
    slc_part_set(1, 16'h0001);
    slc_commit();
    flush_behind_pending(0);
    cover_need(OUT_RD_MISS, "miss evicting a dirty line");
    check_counters();
  endtask

  task automatic test_flush_r1_around();
    wait_init();
    cover_start();
    slc_part_set(1, 16'h0001);
    slc_commit();
    flush_behind_pending(1);
    cover_need(OUT_WR_AROUND, "write-around before the flush");
    check_counters();
  endtask

  // READ OF A LINE WHOSE WRITE-BACK IS PENDING, WITH AND WITHOUT A FLUSH
  task automatic test_flush_wb_pending_read();
    axi_txn single[$];
    wait_init();
    cover_start();
    slc_part_set(1, 16'h0001);
    slc_commit();
    for (int round = 0; round < 8; round++) begin
      la_t lines[$];
      la_t others[$];
      axi_txn evict;
      axi_txn reread;
      int slice;
      bit with_flush;
      with_flush = round % 2;
      slice = round % NSLICES;
      set_lines(slice, 130 + round, 2, 9, lines);
      set_lines((slice + 1) % NSLICES, 130 + round, 8, 9, others);
      run_txn(line_write(0, 1, lines[0], 1));
      foreach (others[i]) submit(line_write(i % NPORTS, 2, others[i], 0));
      wait_quiet();
      mem_hold_b = 1;
      evict = line_read(0, 1, lines[1], 1);
      submit(evict);
      single.delete();
      single.push_back(evict);
      wait_committed(single);
      if (with_flush) slc_flush(PARTID, CLEAN, 0);
      wait_cycles(round);
      reread = line_read(1 % NPORTS, 3, lines[0], 1);
      submit(reread);
      wait_cycles(200);
      mem_hold_b = 0;
      wait_txn(reread);
      if (with_flush) slc_wait_idle();
      wait_quiet();
      run_txn(line_read(0, 4, lines[0], 1));
      clear_flush_status();
    end
    wait_quiet();
    cover_need(OUT_RD_FORWARD, "read forwarded from a pending write-back");
    cover_need(OUT_FLUSH_CLEAN, "flush cleaned lines during the read");
    check_counters();
  endtask

  // RANGE SELECTOR
  // 96 consecutive lines spread over every slice; the range starts and ends
  // part-way through the sets that a slice holds.
  task automatic range_round(flush_kind_e op, la_t first, int start, int count);
    la_t lines[$];
    bit dirty_before[$];
    bit held_before[$];
    for (int i = 0; i < 96; i++) lines.push_back(first + la_t'(i));
    foreach (lines[i]) begin
      if (i % 4 == 3) submit(line_read(i % NPORTS, 1, lines[i], 0));
      else submit(line_write(i % NPORTS, 1, lines[i], 0));
    end
    wait_quiet();
    foreach (lines[i]) begin
      int way;
      set_state s;
      s = get_set(slice_of(lines[i]), set_of_line(lines[i]));
      way = find_way(s, lines[i]);
      held_before.push_back(way >= 0);
      dirty_before.push_back(way >= 0 && s.dirty[way]);
    end
    slc_flush(RANGE, op, 0, {lines[start], 6'd0}, 41'(count) << 6);
    slc_wait_idle();
    foreach (lines[i]) begin
      int way;
      bit in_range;
      set_state s;
      s = get_set(slice_of(lines[i]), set_of_line(lines[i]));
      way = find_way(s, lines[i]);
      in_range = i >= start && i < start + count;
      if (!in_range && ((way >= 0) != held_before[i] || (way >= 0 && s.dirty[way] != dirty_before[i]))) begin
        tb_error($sformatf(
                 "%s flush of lines %0d to %0d changed line %0d (%09h)",
                 op.name(),
                 start,
                 start + count - 1,
                 i,
                 lines[i]
                 ));
      end
    end
    clear_flush_status();
    foreach (lines[i]) if (i % 5 == 0) submit(line_read(i % NPORTS, 2, lines[i], 0));
    wait_quiet();
  endtask

  task automatic test_flush_range();
    wait_init();
    cover_start();
    range_round(CLEAN, la_t'(34'h40003), 5, 70);
    range_round(INV, la_t'(34'h50001), 13, 41);
    range_round(CLEAN_INV, la_t'(34'h60005), 1, 93);

    // A range running past the top of the address space ends there
    begin
      la_t top[$];
      for (int i = 0; i < 24; i++) top.push_back(la_t'(34'h3FFFFFFFF - 23 + i));
      foreach (top[i]) submit(line_write(i % NPORTS, 3, top[i], 0));
      wait_quiet();
      slc_flush(RANGE, CLEAN_INV, 0, {top[8], 6'd0}, 41'h100_0000_0000);
      slc_wait_idle();
      foreach (top[i]) begin
        if (i < 8 && model_way(top[i]) < 0)
          tb_error($sformatf("line %09h below the range was flushed", top[i]));
        if (i >= 8 && model_way(top[i]) >= 0)
          tb_error($sformatf("line %09h at the top of the range was kept", top[i]));
      end
      clear_flush_status();
    end

    // A size of 0 selects nothing
    begin
      longint removed_before;
      removed_before = flush_removed;
      slc_flush(RANGE, INV, 0, {la_t'(34'h40003), 6'd0}, '0);
      slc_wait_idle();
      if (flush_removed != removed_before) tb_error("a range of size 0 removed lines");
      clear_flush_status();
    end
    cover_need(OUT_FLUSH_CLEAN, "range cleaned");
    cover_need(OUT_FLUSH_INV, "range removed");
    check_counters();
  endtask

  // WAY SELECTOR AFTER A HAND-OVER
  task automatic test_flush_way();
    wait_init();
    cover_start();
    for (int round = 0; round < 3; round++) begin
      la_t lines[$];
      flush_kind_e op;
      int kept[$];
      op = (round == 0) ? CLEAN : ((round == 1) ? CLEAN_INV : INV);
      slc_part_set(1, 16'h00FF);
      slc_part_set(2, 16'h0000);
      slc_commit();
      for (int slice = 0; slice < NSLICES; slice++)
      for (int set = 0; set < 3; set++) set_lines(slice, 300 + 4 * round + set, 8, 2, lines);
      foreach (lines[i]) begin
        if (i % 3 == 0) submit(line_read(i % NPORTS, 1, lines[i], 1));
        else submit(line_write(i % NPORTS, 1, lines[i], 1));
      end
      wait_quiet();
      foreach (lines[i]) kept.push_back(model_way(lines[i]));

      // Ways 4 to 7 go to partition 2 and are flushed
      slc_part_set(1, 16'h000F);
      slc_part_set(2, 16'h00F0);
      slc_commit();
      slc_flush(WAY, op, 0, '0, '0, 16'h00F0);
      slc_wait_idle();
      foreach (lines[i]) begin
        int way;
        way = model_way(lines[i]);
        if (kept[i] < 4 && way != kept[i])
          tb_error($sformatf(
                   "line %09h in way %0d, outside the flushed ways, moved", lines[i], kept[i]));
        if (kept[i] >= 4 && op != CLEAN && way >= 0)
          tb_error($sformatf("line %09h still in way %0d after the way flush", lines[i], way));
      end
      clear_flush_status();

      // Partition 2 now fills the handed-over ways
      foreach (lines[i])
      if (i < 16) submit(line_read(i % NPORTS, 2, lines[i] + la_t'(34'h1000000), 2));
      wait_quiet();
      slc_flush(WAY, INV, 0, '0, '0, 16'hFFFF);
      slc_wait_idle();
      clear_flush_status();
    end
    cover_need(OUT_FLUSH_CLEAN, "way cleaned");
    cover_need(OUT_FLUSH_INV, "way removed");
    check_counters();
  endtask

  // REFUSED COMMANDS
  task automatic test_flush_refused();
    la_t lines[$];
    logic [31:0] value;
    longint removed_before;
    wait_init();
    cover_start();
    for (int slice = 0; slice < NSLICES; slice++) set_lines(slice, 400, 16, 1, lines);
    foreach (lines[i]) submit(line_write(i % NPORTS, 1, lines[i], 0));
    wait_quiet();
    slc_irq_clear(32'hFF);

    // A CLEAN that waits on held B responses, then an INV of every way while it runs
    mem_hold_b = 1;
    removed_before = flush_removed;
    slc_flush(PARTID, CLEAN, 0);
    wait_cycles(200);
    check_flush_status(1, 0, 0, "while the first flush runs");
    apb_read(REG_STATUS, value);
    if (!value[3]) tb_error("STATUS.FLUSH_BUSY clear while a flush runs");
    slc_flush(WAY, INV, 0, '0, '0, 16'hFFFF);
    check_flush_status(1, 0, 1, "after a command during a flush");
    clear_flush_status();
    check_flush_status(1, 0, 0, "after clearing REFUSED");
    mem_hold_b = 0;
    slc_wait_idle();
    check_flush_status(0, 1, 0, "after the first flush");
    if (flush_removed != removed_before) tb_error("the refused INV removed lines");
    foreach (lines[i])
      if (model_way(lines[i]) < 0)
        tb_error($sformatf("line %09h lost by the refused command", lines[i]));
    slc_irq_status(value);
    if (!value[IRQ_FLUSH_DONE]) tb_error("IRQ_STATUS.FLUSH_DONE clear after a flush");
    clear_flush_status();
    slc_irq_clear(32'hFF);

    // Operation 0 and selector 3 are refused while idle
    slc_flush_raw(0, 0, 0, '0, '0, '0, 1);
    check_flush_status(0, 0, 1, "after operation 0");
    clear_flush_status();
    slc_flush_raw(2, 3, 0, '0, '0, 16'hFFFF, 1);
    check_flush_status(0, 0, 1, "after selector 3");
    clear_flush_status();
    wait_cycles(2000);
    if (flush_removed != removed_before) tb_error("a refused command removed lines");
    check_flush_status(0, 0, 0, "at the end");
    cover_need(OUT_FLUSH_CLEAN, "first flush cleaned lines");
    check_counters();
  endtask

  // ERROR LOG
  task automatic expect_log(err_log_t log, int kind, int slice, int set, int way, la_t line,
                            bit check_line, string what);
    bit fatal;
    fatal = (kind == 2 || kind == 5);
    if (!log.valid || log.kind != kind || log.fatal != fatal || log.slice != slice) begin
      tb_error($sformatf(
               "%s: log valid %0d kind %0d fatal %0d slice %0d, expected kind %0d fatal %0d slice %0d",
               what,
               log.valid,
               log.kind,
               log.fatal,
               log.slice,
               kind,
               fatal,
               slice
               ));
    end
    if (kind <= 4 && (log.set != set || log.way != way)) begin
      tb_error($sformatf(
               "%s: log set %0d way %0d, expected set %0d way %0d", what, log.set, log.way, set, way
               ));
    end
    if (check_line && log.line != line)
      tb_error($sformatf("%s: log line %09h, expected %09h", what, log.line, line));
    if (kind <= 4 && log.syndrome == 0)
      tb_error($sformatf("%s: syndrome 0 for an ECC error", what));
    if (kind > 4 && log.syndrome != 0)
      tb_error($sformatf("%s: syndrome %02h for a memory response error", what, log.syndrome));
  endtask

  task automatic test_err_log();
    la_t lines[$];
    la_t fills[$];
    la_t victims[$];
    longint expected[6];
    longint count;
    err_log_t log;
    logic [31:0] value;
    int slice;
    int set;
    wait_init();
    slice = NSLICES - 1;
    set = 150;
    set_lines(slice, set, 6, 4, lines);
    set_lines(0, set + 1, 2, 4, fills);
    set_lines(1, set + 2, 2, 4, victims);
    slc_part_set(1, 16'h0001);
    slc_commit();
    foreach (lines[i]) run_txn(line_write(0, 1, lines[i], 0));
    wait_quiet();
    foreach (expected[i]) expected[i] = 0;
    slc_err_log(log);
    if (log.valid || log.lost != 0) tb_error("error log not empty after reset");
    apb_read(REG_IRQ_ENABLE, value);
    if (value != 32'h22)
      tb_error($sformatf("IRQ_ENABLE reads %02h after reset, expected 22", value));

    // Tag CE first, so it is the logged error
    plant_tag_error(slice, set, 0, 1);
    run_txn(line_read(0, 2, lines[0], 0));
    wait_quiet();
    expected[COUNT_TAG_CE]++;
    slc_err_log(log);
    expect_log(log, 1, slice, set, 0, '0, 0, "tag CE");
    if (irq) tb_error("irq_o high for a tag CE, which is not enabled");

    // Tag UE, data CE, data UE
    plant_tag_error(slice, set, 1, 2);
    run_txn(line_read(0, 2, lines[1], 0));
    wait_quiet();
    expected[COUNT_TAG_UE]++;
    if (!irq) tb_error("irq_o low after a tag UE, enabled at reset");
    plant_data_error(lines[2], 3, 1);
    run_txn(line_read(0, 2, lines[2], 0));
    wait_quiet();
    expected[COUNT_DATA_CE]++;
    plant_data_error(lines[3], 4, 2);
    run_txn(line_read(0, 2, lines[3], 0));
    wait_quiet();
    expected[COUNT_DATA_UE]++;

    // Fill SLVERR and DECERR, then a write-back SLVERR
    forced_rd_err[fills[0]] = 2;
    forced_rd_err[fills[1]] = 3;
    run_txn(line_read(0, 2, fills[0], 0));
    run_txn(line_read(0, 2, fills[1], 0));
    wait_quiet();
    expected[COUNT_FILL] += 2;
    run_txn(line_write(0, 3, victims[0], 1));
    wait_quiet();
    forced_wr_err[victims[0]] = 2;
    run_txn(line_read(0, 3, victims[1], 1));
    wait_quiet();
    expected[COUNT_WB]++;
    wait_cycles(100);

    for (int kind = 0; kind < 6; kind++) begin
      slc_err_count(kind, count);
      if (count != expected[kind])
        tb_error($sformatf("ERR_COUNT%0d reads %0d, expected %0d", kind, count, expected[kind]));
    end
    slc_irq_status(value);
    if (value[5:0] != 6'h3F)
      tb_error($sformatf("IRQ_STATUS reads %02h, expected every error cause set", value[7:0]));
    apb_read(REG_STATUS, value);
    if (!value[2]) tb_error("STATUS.INEXACT clear after a tag UE");
    slc_err_log(log);
    expect_log(log, 1, slice, set, 0, '0, 0, "first error kept");
    if (!log.overflow || log.lost != 6)
      tb_error($sformatf("log overflow %0d lost %0d, expected 1 and 6", log.overflow, log.lost));

    // Interrupt follows the enables, causes clear by writing 1
    if (!irq) tb_error("irq_o low with TAG_UE and WB_ERR pending");
    slc_irq_clear(32'h22);
    wait_cycles(2);
    if (irq) tb_error("irq_o high after the enabled causes were cleared");
    slc_irq_enable(32'h04);
    wait_cycles(2);
    if (!irq) tb_error("irq_o low with DATA_CE pending and enabled");
    slc_irq_clear(32'h3F);
    wait_cycles(2);
    if (irq) tb_error("irq_o high after every cause was cleared");
    slc_irq_status(value);
    if (value[5:0] != 0)
      tb_error($sformatf("IRQ_STATUS reads %02h after write 1 to clear", value[7:0]));

    // A cleared log takes the next error with its address
    slc_err_clear();
    slc_err_log(log);
    if (log.valid || log.overflow || log.lost != 0)
      tb_error("error log not cleared by writing VALID");
    plant_data_error(lines[4], 6, 1);
    run_txn(line_read(0, 2, lines[4], 0));
    wait_quiet();
    slc_err_log(log);
    expect_log(log, 3, slice, set, model_way(lines[4]), lines[4], 1, "data CE after clearing");
    if (!irq) tb_error("irq_o low for a data CE with DATA_CE enabled");
    slc_irq_enable(32'h22);
    slc_irq_clear(32'hFF);
    slc_err_clear();
    check_counters();
  endtask

  `TB_TEST(flush_shrink_inflight)
  `TB_TEST(flush_r1_victim)
  `TB_TEST(flush_r1_around)
  `TB_TEST(flush_wb_pending_read)
  `TB_TEST(flush_range)
  `TB_TEST(flush_way)
  `TB_TEST(flush_refused)
  `TB_TEST(err_log)
