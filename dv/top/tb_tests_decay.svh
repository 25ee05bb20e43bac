  // DECAY AND WALKER TESTS
  localparam string DECAY_TEST_NAMES = "paper_decay decay_victim_order walker_starved epoch_hold walker_slots scrub decay_isolation";

  // SHARED STEPS
  task automatic need_decay(output bit present);
    present = HAS_DECAY;
    if (!present) tb_error("test needs epoch stamps, which this variant does not have");
  endtask

  // Wait until a decaying partition is armed: three observed steps after its restart
  task automatic wait_armed(int part, int log2, output bit armed);
    bit reached;
    wait_steps(part, 3, longint'(6) << log2, reached);
    wait_cycles(64);
    armed = reached && armed_now[part];
    if (!armed)
      tb_error($sformatf(
               "partition %0d not armed within six epochs (%0d steps seen)", part, epoch_steps[part]
               ));
  endtask

  // Predicted outcome of a read, taken from the model before the read is issued
  function automatic string predict(la_t line);
    set_state s;
    int way;
    s = get_set(slice_of(line), set_of_line(line));
    way = find_way(s, line);
    return (way >= 0 && !s.pending[way]) ? "H" : "M";
  endfunction

  // REFERENCE STREAM WITH DECAY
  // A Comparison of Capacity Management Schemes for Shared CMP Caches,
  // Section 2.4, Figure 5: A B C D resident in a 4-way set, B and D of the
  // low-priority process decay, the stream is E A B C D E A B C.
  task automatic paper_stream(int set, int first_tag, bit decay, output string outcomes);
    la_t lines[$];
    string names;
    string steps;
    int slice;
    bit armed;
    slice = 5;
    names = "ABCDE";
    steps = "bEAdBCbDEAdBC";
    set_lines(slice, set, 5, first_tag, lines);
    slc_part_cfg(1, 16'h000F);
    slc_part_cfg(2, 16'h000F, 12, decay);
    slc_commit();
    if (decay) begin
      wait_armed(2, 12, armed);
      if (!armed) return;
    end

    // A and C of partition 1, then B and D of partition 2 one epoch apart
    run_txn(line_read(0, 1, lines[0], 1));
    run_txn(line_read(0, 1, lines[2], 1));
    run_txn(line_read(0, 1, lines[1], 2));
    wait_quiet();
    // The view of the set moves only when the walker passes it after a step
    if (decay) begin
      set_state s;
      int stamp_b;
      longint start;
      s = get_set(slice, set);
      stamp_b = int'(s.stamp[model_way(lines[1])]);
      start = cycle;
      while (epoch_view(slice, set, 2) == stamp_b && cycle - start < 3 * 4096) wait_cycles(32);
      if (epoch_view(slice, set, 2) == stamp_b)
        tb_error("the view of partition 2 did not move within three epochs");
    end
    run_txn(line_read(0, 1, lines[3], 2));
    wait_quiet();
    for (int w = 0; w < 4; w++) begin
      if (model_way(lines[w]) < 0 || model_way(lines[w]) > 3)
        tb_error($sformatf("line %s not resident in ways 0 to 3 at the start", names.substr(w, w)));
    end

    outcomes = "";
    foreach (steps[i]) begin
      int index;
      int part;
      index = 0;
      foreach (names[j]) if (names[j] == steps[i] || names[j] == steps[i] - 8'h20) index = j;
      part = (index == 1 || index == 3) ? 2 : 1;
      if (steps[i] >= "a") begin
        bit dead;
        if (!decay) continue;
        wait_dead(lines[index], 12, 6, dead);
        if (!dead) begin
          tb_error($sformatf("line %s never decayed", names.substr(index, index)));
          return;
        end
        foreach (lines[other]) begin
          if (other != index && model_way(lines[other]) >= 0 && model_line_dead(lines[other])) begin
            tb_error($sformatf(
                     "line %s decayed together with %s, the stream needs one dead line",
                     names.substr(
                       other, other
                     ),
                     names.substr(
                       index, index
                     )
                     ));
          end
        end
      end else begin
        outcomes = {outcomes, predict(lines[index])};
        run_txn(line_read(0, 1, lines[index], part));
        wait_quiet();
      end
    end
  endtask

  task automatic test_paper_decay();
    string with_decay;
    string without;
    longint dead_before;
    bit present;
    wait_init();
    need_decay(present);
    if (!present) return;
    dead_before = dead_victims;
    paper_stream(600, 30, 1, with_decay);
    tb_note($sformatf(
            "Figure 5 stream EABCDEABC with decay: model %s, paper MHMHMHHMH, %0d dead victims",
            with_decay,
            dead_victims - dead_before
            ));
    if (with_decay != "MHMHMHHMH")
      tb_error(
        "the decay outcomes differ from the worked example, so the epoch waits were not met");
    if (dead_victims - dead_before != 4)
      tb_error($sformatf("%0d victims taken as dead, the stream needs 4", dead_victims - dead_before
               ));
    paper_stream(601, 30, 0, without);
    tb_note($sformatf(
            "Figure 5 stream with decay off: model %s (tree PLRU), paper LRU MMMMMMMMM", without));
    check_counters();
  endtask

  // VICTIM ORDER
  // Set 444 of slice 2 with mask 16'h00FF for partitions 1 to 3: four lines of
  // decaying partition 1, two of partition 2 without decay, two of decaying
  // partition 3. Line 3 of partition 1 is read every 1,000 cycles.
  bit touch_stop;

  task automatic test_decay_victim_order();
    la_t first[$];
    la_t second[$];
    la_t third[$];
    la_t newcomers[$];
    longint dead_before;
    bit present;
    bit armed;
    bit dead;
    int slice;
    int set;
    wait_init();
    need_decay(present);
    if (!present) return;
    cover_start();
    slice = 2;
    set = 444;
    set_lines(slice, set, 4, 10, first);
    set_lines(slice, set, 2, 20, second);
    set_lines(slice, set, 2, 30, third);
    set_lines(slice, set, 6, 40, newcomers);
    slc_part_cfg(1, 16'h00FF, 12, 1);
    slc_part_cfg(2, 16'h00FF, 12, 0);
    slc_part_cfg(3, 16'h00FF, 12, 1);
    slc_commit();
    wait_armed(1, 12, armed);
    if (!armed) return;
    foreach (first[i]) run_txn(line_write(0, 1, first[i], 1));
    foreach (second[i]) run_txn(line_read(0, 1, second[i], 2));
    foreach (third[i]) run_txn(line_read(0, 1, third[i], 3));
    wait_quiet();

    // Keep line 3 of partition 1 young while the others age
    touch_stop = 0;
    workers++;
    fork
      begin
        while (!touch_stop) begin
          run_txn(line_read(1 % NPORTS, 2, first[3], 1));
          wait_cycles(1000);
        end
        workers--;
      end
    join_none
    wait_dead(first[0], 12, 6, dead);
    if (!dead) tb_error("partition 1 lines never decayed");
    wait_dead(third[0], 12, 2, dead);
    if (!dead) tb_error("partition 3 lines never decayed");
    if (model_line_dead(first[3])) tb_error("a line read within the last epoch counts as dead");
    foreach (second[i])
      if (model_line_dead(second[i]))
        tb_error("a line of a partition without decay counts as dead");

    // Two misses of partition 2 take the lowest dead ways
    dead_before = dead_victims;
    for (int i = 0; i < 2; i++) begin
      run_txn(line_read(0, 3, newcomers[i], 2));
      wait_quiet();
    end
    if (dead_victims - dead_before != 2)
      tb_error($sformatf("%0d of 2 misses took a dead line", dead_victims - dead_before));
    if (model_way(first[0]) >= 0 || model_way(first[1]) >= 0)
      tb_error("the lowest dead ways were not the victims");
    if (model_way(first[3]) < 0) tb_error("the recently read line was evicted");

    // Decay off for partition 3 makes its lines live again
    slc_part_cfg(3, 16'h00FF, 12, 0);
    slc_commit();
    wait_cycles(32);
    foreach (third[i])
      if (model_line_dead(third[i]))
        tb_error("partition 3 line still dead after decay was turned off");
    dead_before = dead_victims;
    for (int i = 2; i < 6; i++) begin
      run_txn(line_read(0, 3, newcomers[i], 2));
      wait_quiet();
    end
    if (dead_victims - dead_before != 1)
      tb_error($sformatf(
               "%0d dead victims after decay was turned off for partition 3, expected 1",
               dead_victims - dead_before
               ));
    if (dead_victims_part[3] != 0) tb_error("a line of partition 3 was taken as dead");
    if (dead_victims_part[2] != 0) tb_error("a line of partition 2 was taken as dead");
    touch_stop = 1;
    wait_workers();
    tb_note($sformatf(
            "victim order: %0d dead and %0d live victims, %0d restamps",
            dead_victims,
            live_victims,
            restamps
            ));
    wait_quiet();
    check_counters();
  endtask

  // WALKER STARVED
  // Every port streams read hits into slice 3 while partition 1 decays at the
  // minimum epoch and misses into its sets, for nine epochs.
  bit starve_stop;

  task automatic test_walker_starved();
    la_t hot[$];
    la_t decaying[$];
    logic [31:0] walk_status;
    longint start_beats;
    longint start_cycle;
    longint dead_before;
    real bandwidth;
    bit present;
    bit armed;
    int slice;
    wait_init();
    need_decay(present);
    if (!present) return;
    slice = 3;
    for (int set = 0; set < 64; set++) set_lines(slice, 100 + set, 2, 5, hot);
    for (int set = 0; set < 8; set++) set_lines(slice, 10 + set, 12, 50, decaying);
    slc_part_cfg(1, 16'h00FF, 12, 1);
    slc_commit();
    foreach (hot[i]) submit(line_read(i % NPORTS, 0, hot[i], 0));

    // Fill the decaying sets, so that the misses below evict rather than take invalid ways
    foreach (decaying[i]) if (i % 12 < 8) submit(line_read(0, 41, decaying[i], 1));
    wait_quiet();
    wait_armed(1, 12, armed);
    if (!armed) return;
    dead_before = dead_victims;
    starve_stop = 0;

    // Hit streams on every port
    for (int port = 0; port < NPORTS; port++) begin
      automatic int p = port;
      workers++;
      fork
        begin
          axi_txn open_list[$];
          int n;
          n = 0;
          while (!starve_stop) begin
            while (open_count(open_list) >= 16) @(posedge clk);
            begin
              axi_txn t;
              // Single-beat reads, so every tag slot of the slice can carry a hit
              t = make_read(p, n % 8, {hot[(n*7+p*31)%hot.size()], 6'(32 * (n % 2))}, 0, BUS_SIZE,
                            1, 0, 0);
              submit(t);
              open_list.push_back(t);
            end
            n++;
          end
          wait_all(open_list);
          workers--;
        end
      join_none
    end

    // Misses and touches of partition 1 in its eight sets
    workers++;
    fork
      begin
        while (!starve_stop) begin
          la_t line;
          line = decaying[urange(0, decaying.size()-1)];
          run_txn(line_read(0, 40, line, 1));
          wait_cycles(urange(100, 900));
        end
        workers--;
      end
    join_none

    wait_cycles(400);
    start_cycle = cycle;
    start_beats = 0;
    for (int port = 0; port < NPORTS; port++) start_beats += req_r_beats[port];
    wait_cycles(9 * 4096);
    bandwidth = 0;
    for (int port = 0; port < NPORTS; port++) bandwidth += real'(req_r_beats[port]);
    bandwidth = (bandwidth - real'(start_beats)) * BUS_BYTES / real'(cycle - start_cycle);
    starve_stop = 1;
    wait_workers();
    wait_quiet();

    slc_walk_status(walk_status);
    tb_note($sformatf(
            "walker starved: read-hit bandwidth into one slice %.1f B/cycle while the walker steals, longest pass %0d cycles, %0d passes, %0d dead victims, %0d restamps",
            bandwidth,
            pass_longest[slice],
            passes[slice],
            dead_victims - dead_before,
            restamps
            ));
    figure("walker_starved_read_hit_bw", $sformatf("%.1f", bandwidth), "B/cycle", "none");
    if (walk_status[7:0] != 0)
      tb_error($sformatf("WALK_STATUS.LATE reads %02h under a hit stream", walk_status[7:0]));
    if (pass_late[slice] != 0)
      tb_error(
        $sformatf(
        "%0d walker passes of slice %0d took longer than 4,096 cycles", pass_late[slice], slice));
    if (passes[slice] < 9)
      tb_error($sformatf("slice %0d started only %0d walker passes", slice, passes[slice]));
    if (dead_victims == dead_before)
      tb_error("no miss found a dead line, so the dead rule was not exercised");
    check_counters();
  endtask

  // EPOCH HOLD (L5)
  // A CLEAN flush with every B response held keeps revisiting one set of
  // slice 4, so that slice's walker pass runs late. Partition 1 must not step
  // twice before slice 4 starts its next pass.
  task automatic test_epoch_hold();
    la_t dirty[$];
    la_t other[$];
    logic [31:0] walk_status;
    logic [31:0] irq_status;
    longint steps_before;
    longint hold_start;
    bit present;
    bit armed;
    bit reached;
    int slice;
    wait_init();
    need_decay(present);
    if (!present) return;
    slice = 4;
    slc_part_cfg(1, 16'hFFFF, 12, 1);
    slc_commit();
    for (int set = 0; set < 32; set++) set_lines(slice, 200 + set, 2, 7, dirty);
    set_lines(0, 20, 4, 7, other);
    foreach (dirty[i]) submit(line_write(i % NPORTS, 1, dirty[i], 0));
    wait_quiet();
    wait_armed(1, 12, armed);
    if (!armed) return;
    slc_irq_clear(32'hFF);
    apb_write(REG_WALK_STATUS, 32'hFF);

    // Hold every B response and clean partition 0
    mem_hold_b = 1;
    keepalive_stop = 0;
    keepalive(0, other, 2);
    slc_flush(PARTID, CLEAN, 0);
    hold_start = cycle;
    steps_before = epoch_steps[1];
    wait_cycles(3 * 4096 + 1000);
    slc_walk_status(walk_status);
    slc_irq_status(irq_status);
    tb_note($sformatf(
            "epoch hold: partition 1 stepped %0d times in %0d cycles with slice %0d held, %0d passes there",
            epoch_steps[1] - steps_before,
            cycle - hold_start,
            slice,
            passes[slice]
            ));
    if (!walk_status[slice])
      tb_error($sformatf("WALK_STATUS.LATE bit %0d clear while the flush starves the walker", slice
               ));
    if (!irq_status[IRQ_WALK_LATE]) tb_error("IRQ_STATUS.WALK_LATE clear after a late pass");
    if (epoch_steps[1] - steps_before > 1)
      tb_error("partition 1 stepped more than once while slice 4's pass was late");

    // Released, the flush completes and the epochs move again
    mem_hold_b = 0;
    slc_wait_idle();
    wait_steps(1, 2, 4 * 4096, reached);
    if (!reached) tb_error("partition 1 epochs did not resume after the late pass finished");
    keepalive_stop = 1;
    wait_workers();
    apb_write(REG_WALK_STATUS, 32'hFF);
    slc_walk_status(walk_status);
    if (walk_status[7:0] != 0)
      tb_error($sformatf("WALK_STATUS reads %02h after write 1 to clear", walk_status[7:0]));
    wait_quiet();
    check_counters();
  endtask

  // WALKER SLOTS (B4)
  // Misses at memory rate in every slice while partition 1, idle and decaying,
  // holds lines the walker must restamp.
  task automatic test_walker_slots();
    la_t idle[$];
    logic [31:0] walk_status;
    longint start_records[NSLICES];
    longint start_walk[NSLICES];
    longint start_beats;
    longint restamps_before;
    longint window;
    real bandwidth;
    bit present;
    bit armed;
    wait_init();
    need_decay(present);
    if (!present) return;
    slc_part_cfg(1, 16'h000F, 12, 1);
    slc_part_cfg(0, 16'hFFF0);
    slc_commit();
    for (int slice = 0; slice < NSLICES; slice++)
      for (int set = 0; set < 16; set++) set_lines(slice, set * 64, 4, 3, idle);
    foreach (idle[i]) submit(line_read(i % NPORTS, 2, idle[i], 1));
    wait_quiet();
    wait_armed(1, 12, armed);
    if (!armed) return;
    set_latency(140, 160);
    restamps_before = restamps;
    window = 3 * 4096;
    fork
      for (int port = 0; port < NPORTS; port++) begin
        automatic int p = port;
        workers++;
        fork
          begin
            axi_txn open_list[$];
            for (int n = 0; n < 2400; n++) begin
              while (open_count(open_list) >= 40) @(posedge clk);
              begin
                axi_txn t;
                t = make_read(
                  p,
                  n % 16,
                  {
                    la_t'(34'h200000 + (p * 8192 + n) * 2), 6'd0
                  },
                  128 / BUS_BYTES - 1,
                  BUS_SIZE,
                  1,
                  0,
                  0
                );
                submit(t);
                open_list.push_back(t);
              end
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
        for (int slice = 0; slice < NSLICES; slice++) start_walk[slice] = walk_steps[slice];
        wait_cycles(int'(window));
        bandwidth = 0;
        for (int m = 0; m < NMEM; m++) bandwidth += real'(mem_r_beats[m]);
        bandwidth = (bandwidth - real'(start_beats)) * BUS_BYTES / real'(window);
      end
    join
    wait_workers();
    wait_quiet();
    slc_walk_status(walk_status);
    begin
      string text;
      text = "";
      for (int slice = 0; slice < NSLICES; slice++)
      text = {text, $sformatf(" %0d", walk_steps[slice] - start_walk[slice])};
      tb_note($sformatf(
              "walker slots: memory read bandwidth %.1f of %0d B/cycle under misses, walk steps per slice in %0d cycles:%s, longest pass %0d cycles, %0d restamps",
              bandwidth,
              NMEM * BUS_BYTES,
              window,
              text,
              pass_longest[0],
              restamps - restamps_before
              ));
    end
    figure("walker_slots_memory_read_bw", $sformatf("%.1f", bandwidth), "B/cycle", "none");
    if (walk_status[7:0] != 0)
      tb_error($sformatf("WALK_STATUS.LATE reads %02h under a miss stream", walk_status[7:0]));
    for (int slice = 0; slice < NSLICES; slice++) begin
      if (pass_late[slice] != 0)
        tb_error($sformatf("slice %0d ran %0d late walker passes", slice, pass_late[slice]));
    end
    if (restamps == restamps_before) tb_error("the walker restamped no line of the idle partition");
    check_counters();
  endtask

  // SCRUB AND TAG REWRITE (L1)
  task automatic test_scrub();
    la_t lines[$];
    la_t tag_lines[$];
    logic [287:0] clean_row;
    logic [287:0] row;
    logic [575:0] clean_tag;
    logic [575:0] tag_word;
    longint base_count[6];
    longint count;
    longint pass_now;
    int slice;
    int set;
    int ce_way;
    int ue_way;
    wait_init();
    slice = 1;
    set = 50;
    set_lines(slice, set, 16, 3, lines);
    set_lines(slice, set + 8, 1, 3, tag_lines);
    foreach (lines[i]) run_txn(line_write(i % NPORTS, 1, lines[i], 0));
    run_txn(line_read(0, 1, tag_lines[0], 0));
    wait_quiet();
    for (int kind = 0; kind < 6; kind++) slc_err_count(kind, base_count[kind]);
    slc_walk_cfg(1, 0);
    wait_cycles(200);

    // Plant in the ways the next two passes scrub
    cover_start();
    pass_now = passes[slice];
    if (pass_now == 0) begin
      tb_error("no walker pass seen in the trace");
      return;
    end
    ce_way = int'((pass_now + 1) % 16);
    ue_way = int'((pass_now + 2) % 16);
    data_row_read(slice, set, ce_way, 0, clean_row);
    plant_data_error(lines[ce_way], 1, 1);
    plant_data_error(lines[ue_way], 6, 2);
    tag_word_read(slice, set + 8, clean_tag);
    plant_tag_error(slice, set + 8, 0, 1);
    while ((passes[slice] < pass_now + 3 || walk_p[slice] <= set + 8) && cycle < 300000)
      wait_cycles(64);
    wait_cycles(200);

    data_row_read(slice, set, ce_way, 0, row);
    if (row != clean_row) tb_error("single-bit data error not corrected in place by the scrub");
    tag_word_read(slice, set + 8, tag_word);
    if (tag_word != clean_tag) tb_error("single-bit tag error not rewritten by the walker");
    slc_err_count(COUNT_DATA_CE, count);
    if (count - base_count[COUNT_DATA_CE] != 1)
      tb_error($sformatf(
               "%0d data CE counted for one planted error", count - base_count[COUNT_DATA_CE]));
    slc_err_count(COUNT_DATA_UE, count);
    if (count - base_count[COUNT_DATA_UE] != 1)
      tb_error($sformatf(
               "%0d data UE counted for one planted error", count - base_count[COUNT_DATA_UE]));
    slc_err_count(COUNT_TAG_CE, count);
    if (count - base_count[COUNT_TAG_CE] != 1)
      tb_error($sformatf(
               "%0d tag CE counted for one planted error", count - base_count[COUNT_TAG_CE]));
    if (scrubs_queued[slice] == 0) tb_error("no scrub seen in the walk records");

    // Reads after the scrub: no new CE, the poisoned word answers SLVERR
    run_txn(line_read(0, 2, lines[ce_way], 0));
    run_txn(line_read(0, 2, lines[ue_way], 0));
    wait_quiet();
    slc_err_count(COUNT_DATA_CE, count);
    if (count - base_count[COUNT_DATA_CE] != 1)
      tb_error("a scrubbed line reported its corrected error again");

    // L1: a write right behind the read that corrects a word is kept
    slc_walk_cfg(0, 0);
    for (int gap = 0; gap < 6; gap++) begin
      la_t line;
      axi_txn read;
      axi_txn write;
      line = lines[(gap+4)%16];
      plant_data_error(line, 0, 1);
      read = line_read(0, 3, line, 0);
      write = partial_write(1 % NPORTS, 3, line, 0, 8, 0);
      submit(read);
      wait_cycles(gap);
      submit(write);
      wait_txn(read);
      wait_txn(write);
      wait_cycles(50);
      run_txn(line_read(0, 4, line, 0));
    end
    wait_quiet();
    tb_note($sformatf(
            "scrub: %0d scrubs queued in slice %0d, %0d rewrites traced",
            scrubs_queued[slice],
            slice,
            rcw_records
            ));
    cover_need(OUT_RCW, "correctable read hit rewritten");
    check_counters();
  endtask

  // ISOLATION WITH DECAYING AGGRESSORS
  task automatic test_decay_isolation();
    la_t victim[$];
    la_t aggressor[$];
    longint alone;
    longint alone_reg;
    longint alone_misses;
    longint shared;
    longint shared_reg;
    longint evicted_before;
    bit present;
    bit armed;
    wait_init();
    need_decay(present);
    if (!present) return;
    slc_part_cfg(1, 16'h000F);
    slc_part_cfg(2, 16'h0FF0, 12, 1);
    slc_part_cfg(3, 16'hF000, 12, 1);
    slc_commit();
    for (int slice = 0; slice < NSLICES; slice++) begin
      for (int set = 0; set < 4; set++) begin
        set_lines(slice, 520 + set, 4, 100, victim);
        set_lines(slice, 520 + set, 40, 200, aggressor);
      end
    end
    foreach (victim[i]) run_txn(line_read(0, 0, victim[i], 1));
    wait_quiet();
    wait_armed(2, 12, armed);
    evicted_before = evicted_part[1];
    victim_rounds(4, victim, alone, alone_reg, alone_misses);
    set_backpressure(10);
    shared = 0;
    shared_reg = 0;

    // Two bursts of aggressor traffic four epochs apart, so the second meets dead lines
    for (int burst = 0; burst < 2; burst++) begin
      for (int port = 1; port < NPORTS; port++) spawn_cpu(port, 300, aggressor, 2 + (port % 2), 8);
      for (int round = 0; round < 3; round++) begin
        longint part_hits;
        longint part_reg;
        longint part_misses;
        victim_rounds(2, victim, part_hits, part_reg, part_misses);
        shared += part_hits;
        shared_reg += part_reg;
      end
      wait_workers();
      if (burst == 0) wait_cycles(4 * 4096);
    end
    wait_quiet();
    tb_note($sformatf(
            "decay isolation: partition 1 hits %0d alone over 4 rounds, %0d over 12 rounds with decaying aggressors, %0d evictions, %0d dead victims",
            alone,
            shared,
            evicted_part[1] - evicted_before,
            dead_victims
            ));
    if (alone != longint'(4 * victim.size()) || shared != longint'(12 * victim.size()) || shared_reg != shared) begin
      tb_error("partition 1 missed under decaying aggressors");
    end
    if (evicted_part[1] != evicted_before)
      tb_error("partition 1 lines were evicted by decaying partitions");
    if (dead_victims == 0) tb_error("no aggressor line was taken as dead");
    check_counters();
  endtask

  `TB_TEST(paper_decay)
  `TB_TEST(decay_victim_order)
  `TB_TEST(walker_starved)
  `TB_TEST(epoch_hold)
  `TB_TEST(walker_slots)
  `TB_TEST(scrub)
  `TB_TEST(decay_isolation)
