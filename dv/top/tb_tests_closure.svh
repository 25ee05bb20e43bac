  // CORNER CASE TESTS
  localparam string CLOSURE_TEST_NAMES = "flush_walker ue_dirty_victim";

  bit closure_stop;

  // WALKER AGAINST A LONG FLUSH
  // A CLEAN_INV of a partition whose lines are all dirty, with write responses
  // slow enough that the flush outlasts eight minimum epochs, while partition 1
  // decays at 2^12 and keeps missing and hitting in the flushed slice and in
  // one other. Urgent walk steps go ahead of flush steps, so no pass may run late.
  longint closure_wait_max;

  task automatic decay_reader(la_t lines[$], bit timed);
    workers++;
    fork
      begin
        while (!closure_stop) begin
          axi_txn t;
          t =
            line_read(urange(0, NPORTS - 1), timed ? 40 : 41, lines[urange(0, lines.size()-1)], 1);
          run_txn(t);
          if (timed && t.t_done - t.t_submit > closure_wait_max)
            closure_wait_max = t.t_done - t.t_submit;
          wait_cycles(urange(100, 900));
        end
        workers--;
      end
    join_none
  endtask

  task automatic test_flush_walker();
    la_t dirty[$];
    la_t decaying[$];
    la_t remote[$];
    logic [31:0] walk_status;
    logic [31:0] irq_status;
    longint flush_start;
    longint flush_cycles;
    longint steps_before;
    longint victims_before;
    longint dead_before;
    longint late_before[NSLICES];
    bit present;
    bit armed;
    int slice;
    wait_init();
    need_decay(present);
    if (!present) return;
    slice = 2;
    slc_part_cfg(1, 16'hFF00, 12, 1);
    slc_commit();

    // Partition 0 dirty in 240 sets, partition 1 clean and full in eight others here and in slice 5
    for (int set = 0; set < 240; set++) set_lines(slice, 300 + set, 2, 9, dirty);
    for (int set = 0; set < 8; set++) set_lines(slice, 20 + set, 12, 60, decaying);
    for (int set = 0; set < 8; set++) set_lines(5, 20 + set, 12, 60, remote);
    foreach (dirty[i]) submit(line_write(i % NPORTS, i % 4, dirty[i], 0));
    foreach (decaying[i]) if (i % 12 < 8) submit(line_read(i % NPORTS, 8, decaying[i], 1));
    foreach (remote[i]) if (i % 12 < 8) submit(line_read(i % NPORTS, 9, remote[i], 1));
    wait_quiet();
    wait_armed(1, 12, armed);
    if (!armed) return;
    slc_irq_clear(32'hFF);
    apb_write(REG_WALK_STATUS, 32'hFF);
    for (int s = 0; s < NSLICES; s++) late_before[s] = pass_late[s];

    // Sixteen write-back entries and B after about 1,500 cycles give roughly
    // 45,000 cycles for the 480 lines.
    mem_b_lat_min = 1400;
    mem_b_lat_max = 1600;
    closure_stop = 0;
    closure_wait_max = 0;
    decay_reader(decaying, 1);
    decay_reader(remote, 0);

    steps_before = epoch_steps[1];
    victims_before = dead_victims + live_victims;
    dead_before = dead_victims;
    slc_flush(PARTID, CLEAN_INV, 0);
    flush_start = cycle;
    slc_wait_idle(300000);
    flush_cycles = cycle - flush_start;
    closure_stop = 1;
    wait_workers();
    mem_b_lat_min = -1;
    wait_quiet();

    slc_walk_status(walk_status);
    slc_irq_status(irq_status);
    tb_note($sformatf(
            "flush of %0d dirty lines took %0d cycles, partition 1 stepped %0d times, %0d victims (%0d dead), longest pass %0d cycles in slice %0d, longest read of slice %0d %0d cycles",
            dirty.size(),
            flush_cycles,
            epoch_steps[1] - steps_before,
            dead_victims + live_victims - victims_before,
            dead_victims - dead_before,
            pass_longest[slice],
            slice,
            slice,
            closure_wait_max
            ));
    figure("flush_walker_flushed_slice_read_wait", $sformatf("%0d", closure_wait_max), "cycles",
           "none");
    if (flush_cycles <= 8 * 4096)
      tb_error($sformatf(
               "flush took only %0d cycles, the test needs more than %0d", flush_cycles, 8 * 4096));
    if (walk_status[7:0] != 0)
      tb_error($sformatf("WALK_STATUS.LATE reads %02h during a long flush", walk_status[7:0]));
    if (irq_status[IRQ_WALK_LATE]) tb_error("IRQ_STATUS.WALK_LATE set during a long flush");
    for (int s = 0; s < NSLICES; s++) begin
      if (pass_late[s] != late_before[s])
        tb_error($sformatf(
                 "%0d walker passes of slice %0d ran late during the flush",
                 pass_late[s] - late_before[s],
                 s
                 ));
    end
    if (epoch_steps[1] - steps_before < flush_cycles / 4096 - 1) begin
      tb_error($sformatf(
               "partition 1 stepped %0d times in %0d cycles at epoch 2^12",
               epoch_steps[1] - steps_before,
               flush_cycles
               ));
    end
    if (dead_victims == dead_before)
      tb_error("no miss of partition 1 took a dead line during the flush");
    if (model_lines_of(0) != 0)
      tb_error($sformatf("%0d lines of partition 0 left after CLEAN_INV", model_lines_of(0)));
    foreach (dirty[i]) begin
      string why;
      if (!memory_holds_image(dirty[i], why))
        tb_error($sformatf("memory does not hold line %09h after the flush: %s", dirty[i], why));
    end
    cover_need(OUT_FLUSH_INV, "flush dropped lines");
    check_counters();
  endtask

  // UNCORRECTABLE ERROR IN A DIRTY VICTIM
  // A double flip in one word of a dirty line, planted through the back door,
  // must reach memory as poison on that word only, once by a miss that evicts
  // the line and once by a CLEAN flush of another line.
  task automatic expect_memory_poison(la_t line, int word, string what);
    line_val_t stored;
    string why;
    stored = mem_get(line);
    if (stored.poison != 8'(1 << word))
      tb_error($sformatf(
               "%s: memory poison %02h for line %09h, expected word %0d only",
               what,
               stored.poison,
               line,
               word
               ));
    if (!memory_holds_image(line, why))
      tb_error($sformatf("%s: memory does not hold line %09h: %s", what, line, why));
  endtask

  task automatic expect_data_ue(la_t line, int set, longint count, string what);
    err_log_t log;
    longint value;
    logic [31:0] irq_status;
    slc_err_log(log);
    expect_log(log, 4, slice_of(line), set, 0, line, 1, what);
    slc_err_count(COUNT_DATA_UE, value);
    if (value != count)
      tb_error($sformatf("%s: ERR_COUNT3 reads %0d, expected %0d", what, value, count));
    slc_irq_status(irq_status);
    if (!irq_status[IRQ_DATA_UE]) tb_error($sformatf("%s: IRQ_STATUS.DATA_UE clear", what));
  endtask

  // A read of a line whose word came back poisoned from memory
  task automatic expect_poison_read(la_t line, int word, string what);
    axi_txn t;
    bit slverr;
    t = line_read(0, 5, line, 1);
    run_txn(t);
    slverr = 0;
    for (int beat = 0; beat < t.beats(); beat++) begin
      if (t.rresp[beat] == 2 && t.ruser[beat] != 0) slverr = 1;
    end
    if (t.ops[0].outcome != OUT_RD_MISS)
      tb_error($sformatf("%s: read of line %09h did not miss", what, line));
    if (!slverr)
      tb_error($sformatf(
               "%s: read of line %09h with word %0d poisoned in memory got no SLVERR with RUSER",
               what,
               line,
               word
               ));
  endtask

  task automatic test_ue_dirty_victim();
    la_t evicted[$];
    la_t cleaned[$];
    longint value;
    int slice;
    int set;
    int word;
    int flush_word;
    wait_init();
    slice = NSLICES - 1;
    set = 77;
    set_lines(slice, set, 2, 30, evicted);
    set_lines(slice, set + 1, 2, 30, cleaned);

    // Partition 1 fills way 0 only, so every miss of a set evicts the line there
    slc_part_set(1, 16'h0001);
    slc_commit();
    run_txn(line_write(0, 1, evicted[0], 1));
    run_txn(line_write(1 % NPORTS, 1, cleaned[0], 1));
    wait_quiet();
    slc_err_clear();
    slc_irq_clear(32'hFF);

    // Eviction by a miss
    word = urange(0, 7);
    plant_data_error(evicted[0], word, 2);
    run_txn(line_read(0, 2, evicted[1], 1));
    wait_quiet();
    wait_cycles(16);
    expect_memory_poison(evicted[0], word, "evicted by a miss");
    expect_data_ue(evicted[0], set, 1, "evicted by a miss");

    // Write-back by a CLEAN flush of the other line's range
    slc_err_clear();
    flush_word = (word + urange(1, 7)) % 8;
    plant_data_error(cleaned[0], flush_word, 2);
    slc_flush(RANGE, CLEAN, 0, {cleaned[0], 6'd0}, 41'd64);
    slc_wait_idle();
    wait_quiet();
    wait_cycles(16);
    expect_memory_poison(cleaned[0], flush_word, "cleaned by a flush");
    expect_data_ue(cleaned[0], set + 1, 2, "cleaned by a flush");
    cover_need(OUT_FLUSH_CLEAN, "flush cleaned the line");

    // The clean copy goes out without a write-back, then both lines come back from memory
    run_txn(line_read(0, 2, cleaned[1], 1));
    wait_quiet();
    expect_poison_read(evicted[0], word, "after the miss eviction");
    expect_poison_read(cleaned[0], flush_word, "after the flush");
    wait_quiet();
    slc_err_count(COUNT_DATA_UE, value);
    if (value != 2)
      tb_error(
        $sformatf(
        "ERR_COUNT3 reads %0d at the end, expected 2 (poison from memory is no new error)", value));
    slc_err_clear();
    slc_irq_clear(32'hFF);
    check_counters();
  endtask

  `TB_TEST(flush_walker)
  `TB_TEST(ue_dirty_victim)
