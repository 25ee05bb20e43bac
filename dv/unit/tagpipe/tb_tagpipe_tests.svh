// Test bodies of the tag pipeline testbench, selected by +test=<name>.

function automatic void masks_all(ref bit [15:0] masks[PARTS], input bit [15:0] value);
  foreach (masks[part]) masks[part] = value;
endfunction

function automatic void lines_in_set(ref line_addr_t lines[$], input int set, input int count,
                                     input int first_tag = 1);
  for (int tag = first_tag; tag < first_tag + count; tag++) lines.push_back(make_line(set, tag));
endfunction

task automatic run_cycles(int count);
  repeat (count) step();
endtask

// Partitions 0-2 own disjoint ways, partition 3 has an empty mask.
task automatic split_masks();
  bit [15:0] masks[PARTS];
  masks_all(masks, 16'hFFFF);
  masks[0] = 16'h00FF;
  masks[1] = 16'h0F00;
  masks[2] = 16'hF000;
  masks[3] = 16'h0000;
  set_masks(masks);
endtask

task automatic test_random_set();
  line_addr_t lines[$];
  lines_in_set(lines, 77, 24);
  split_masks();
  mshr_limit = 4;
  wb_limit = 3;
  land_gap_percent = 25;
  for (int count = 0; count < 3000; count++) begin
    push_random(lines, 4);
    if (pending.size() > 8) wait_idle_some(8);
  end
  wait_idle();
  drain_resources();
endtask

task automatic wait_idle_some(int level);
  int start;
  start = cycle_count;
  while (pending.size() > level && cycle_count - start < 20000) step();
endtask

task automatic test_random_sets();
  line_addr_t lines [$];
  bit [15:0]  masks [PARTS];
  for (int set = 0; set < 4; set++) lines_in_set(lines, 300 + set * 5, 12, 40);
  stall_percent = 20;
  land_gap_percent = 25;
  mshr_limit = 6;
  wb_limit = 4;
  for (int count = 0; count < 4000; count++) begin
    push_random(lines, 3);
    if (pending.size() > 8) wait_idle_some(8);
    if (count % 97 == 0) begin
      masks_all(masks, 16'hFFFF);
      masks[0] = 16'(1 << ($urandom % 16)) | 16'($urandom);
      masks[1] = ($urandom % 4 == 0) ? 16'h0000 : ~masks[0];
      masks[2] = 16'($urandom);
      set_masks(masks);
    end
  end
  wait_idle();
  drain_resources();
  if (landed_req == 0 || landed_install == 0 || landed_maint == 0) fail("a landing was never used");
endtask

// A miss evicts dirty Y and a read of Y follows right behind it.
task automatic test_o1();
  line_addr_t lines [$];
  bit [15:0]  masks [PARTS];
  int         set;
  int         victim;
  line_addr_t victim_line;
  masks_all(masks, 16'hFFFF);
  masks[0] = 16'h000F;
  set_masks(masks);
  gap_percent = 0;
  stall_percent = 0;
  for (int round = 0; round < 12; round++) begin
    set = 500 + round;
    lines.delete();
    lines_in_set(lines, set, 5);
    for (int index = 0; index < 4; index++) push(lines[index], 1, 1, HINT_NORMAL, 0);
    wait_idle();
    victim = model_plru_victim(16'h000F, model_plru[set]);
    victim_line = model_tags[set][victim].line;
    wb_full_min = (round % 2) ? 1 : 80;
    wb_full_max = (round % 2) ? 2 : 90;
    push(lines[4], 0, 0, HINT_NORMAL, 0);
    // Odd rounds give the victim data time to reach the write-back buffer.
    if (round % 2) run_cycles(12);
    push(victim_line, 0, 0, HINT_NORMAL, 0);
    push(victim_line, 1, 0, HINT_NORMAL, 0);
    wait_idle();
  end
  drain_resources();
  if (outcome_count[OUT_RD_FORWARD] == 0) fail("no read was forwarded from a write-back");
endtask

// Writes stream onto a line while its fetch-and-merge fill installs.
task automatic test_o2();
  line_addr_t line;
  gap_percent = 0;
  stall_percent = 0;
  for (int round = 0; round < 8; round++) begin
    line = make_line(600 + round, 3);
    fill_min = 6 + round;
    fill_max = 6 + round;
    push(line, 1, 0, HINT_NORMAL, 0);
    for (int count = 0; count < 30; count++) push(line, 1, count % 3 == 0, HINT_NORMAL, 0);
    wait_idle();
  end
  drain_resources();
  if (outcome_count[OUT_WR_MERGE] == 0 || outcome_count[OUT_WR_HIT] == 0) begin
    fail("the stream did not both merge and hit");
  end
endtask

// With every MSHR taken, a partial write parks and a full-line write to the line follows it.
task automatic test_o3();
  line_addr_t line;
  gap_percent = 0;
  stall_percent = 0;
  mshr_limit = 1;
  for (int round = 0; round < 6; round++) begin
    mshr_hold = 1'b1;
    push(make_line(700 + round, 9), 0, 0, HINT_NORMAL, 0);
    run_cycles(10);
    line = make_line(700 + round, 4);
    push(line, 1, 0, HINT_NORMAL, 0, 0, 1, 5);
    push(line, 1, 1, HINT_NORMAL, 0, 0, 1, 5);
    push(line, 0, 0, HINT_NORMAL, 0, 0, 1, 5);
    run_cycles(60);
    mshr_hold = 1'b0;
    wait_idle();
  end
  drain_resources();
  if (parks < 12) fail("the writes did not park behind each other");
endtask

// The replay queue fills up while new requests keep arriving.
task automatic test_l2();
  int most_parked;
  int parked_now;
  gap_percent = 0;
  stall_percent = 0;
  error_percent = 0;
  mshr_limit = 1;
  mshr_hold = 1'b1;
  for (int index = 0; index < 40; index++)
    push(make_line(100 + index % 10, 20 + index), 0, 0, HINT_NORMAL, 0);
  most_parked = 0;
  repeat (400) begin
    step();
    parked_now = 0;
    foreach (model_ops[key]) parked_now += model_ops[key].parked;
    if (parked_now > most_parked) most_parked = parked_now;
  end
  if (most_parked != REPLAYS) fail($sformatf("replay queue held at most %0d ops", most_parked));
  if (pending.size() == 0) fail("new requests did not stop at a full replay queue");
  if (outcome_count[OUT_INSTALL] == 0) fail("installs stopped with the replay queue full");
  mshr_hold = 1'b0;
  wait_idle();
  drain_resources();
endtask

// Partition tables change while a miss stream allocates.
task automatic test_l8();
  bit [15:0] masks [PARTS];
  line_addr_t lines [$];
  for (int set = 0; set < 3; set++) lines_in_set(lines, 800 + set, 20, 1);
  stall_percent = 30;
  gap_percent = 0;
  for (int count = 0; count < 1500; count++) begin
    push(lines[$urandom%lines.size()], $urandom % 2, $urandom % 2, HINT_NORMAL, 0);
    if (pending.size() > 4) wait_idle_some(4);
    masks_all(masks, 16'hFFFF);
    masks[0] = (count % 2) ? 16'h00FF : 16'h000F;
    set_masks(masks);
  end
  wait_idle();
  drain_resources();
endtask

// Exclusive pairs from several ports and IDs against plain writes.
task automatic test_excl();
  line_addr_t lines[$];
  lines_in_set(lines, 900, 3);
  lines_in_set(lines, 901, 3);
  for (int count = 0; count < 1500; count++) begin
    int port;
    int id;
    line_addr_t line;
    port = int'($urandom % NumPorts);
    id = int'($urandom % 6);
    line = lines[$urandom % lines.size()];
    case ($urandom % 4)
      0: push(line, 0, 0, HINT_NORMAL, 0, 1, port, id);
      1: push(line, 1, $urandom % 2, hint_e'($urandom % 3), 0, 1, port, id);
      2: begin
        push(line, 0, 0, HINT_NORMAL, 0, 1, port, id);
        push(line, 1, 0, HINT_NORMAL, 0, 1, port, id);
      end
      default: push(line, 1, 0, HINT_NORMAL, 0, 0, port, id);
    endcase
    if (pending.size() > 6) wait_idle_some(6);
  end
  // Ten reservations against eight entries: the oldest two are replaced
  wait_idle();
  for (int id = 0; id < 10; id++) push(lines[0], 0, 0, HINT_NORMAL, 0, 1, 0, 20 + id);
  for (int id = 0; id < 10; id++) push(lines[0], 1, 0, HINT_NORMAL, 0, 1, 0, 20 + id);
  wait_idle();
  drain_resources();
  if (outcome_count[OUT_EXCL_FAIL] == 0) fail("no exclusive write failed");
endtask

function automatic void flip_tag_bit(int set, int way, int bit_index);
  logic [575:0] word;
  word = tag_word(set);
  word[way * TAG_ENTRY_W + bit_index] = !word[way * TAG_ENTRY_W + bit_index];
  set_tag_word(set, word);
endfunction

// Correctable and uncorrectable tag errors on resident lines
task automatic test_ecc();
  line_addr_t lines [$];
  int         way;
  stall_percent = 0;
  error_percent = 0;
  for (int round = 0; round < 6; round++) begin
    lines.delete();
    lines_in_set(lines, 40 + round, 4, 7);
    foreach (lines[index]) push(lines[index], round % 2, 1, HINT_NORMAL, 0);
    wait_idle();
    drain_resources();
    run_cycles(5);

    way = hit_way(lines[1]);
    flip_tag_bit(40 + round, way, (round * 5) % TAG_ENTRY_W);
    expect_err_set = 40 + round;
    expect_err_way = way;
    expect_err_kind = ERR_TAG_CE;
    injected_ue = 1'b0;
    push(lines[1], 0, 0, HINT_NORMAL, 0);
    push(lines[1], 0, 0, HINT_NORMAL, 0);
    wait_idle();

    way = hit_way(lines[2]);
    flip_tag_bit(40 + round, way, 3);
    flip_tag_bit(40 + round, way, 11 + round);
    model_tags[40 + round][way].valid = 1'b0;
    expect_err_way = way;
    expect_err_kind = ERR_TAG_UE;
    injected_ue = 1'b1;
    push(lines[2], 0, 0, HINT_NORMAL, 0);
    wait_idle();
    drain_resources();
    injected_ue = 1'b0;
  end
  if (err_seen != 12) fail($sformatf("%0d tag error events, expected 12", err_seen));
endtask

// Several bad ways in one set: one event per op, for the lowest uncorrectable way or else the
// lowest corrected way, and every bad way repaired by the op's set write
task automatic test_ecc_multi();
  line_addr_t lines [$];
  int         ways [4];
  int         low;
  stall_percent = 0;
  error_percent = 0;
  for (int round = 0; round < 4; round++) begin
    lines.delete();
    lines_in_set(lines, 60 + round, 6, 11);
    foreach (lines[index]) push(lines[index], round % 2, 1, HINT_NORMAL, 0);
    wait_idle();
    drain_resources();
    run_cycles(5);
    for (int index = 0; index < 4; index++) ways[index] = hit_way(lines[index+1]);

    // Two correctable ways
    flip_tag_bit(60 + round, ways[0], (round * 7 + 2) % TAG_ENTRY_W);
    flip_tag_bit(60 + round, ways[1], (round * 3 + 30) % TAG_ENTRY_W);
    low = (ways[0] < ways[1]) ? ways[0] : ways[1];
    expect_err_set = 60 + round;
    expect_err_way = low;
    expect_err_kind = ERR_TAG_CE;
    injected_ue = 1'b0;
    push(lines[0], 0, 0, HINT_NORMAL, 0);
    wait_idle();

    // A correctable way below an uncorrectable one, flipped after the repair has been written
    run_cycles(5);
    low = (ways[2] < ways[3]) ? ways[2] : ways[3];
    flip_tag_bit(60 + round, low, 5 + round);
    flip_tag_bit(60 + round, ways[2] + ways[3] - low, 1);
    flip_tag_bit(60 + round, ways[2] + ways[3] - low, 20 + round);
    model_tags[60 + round][ways[2] + ways[3] - low].valid = 1'b0;
    expect_err_way = ways[2] + ways[3] - low;
    expect_err_kind = ERR_TAG_UE;
    injected_ue = 1'b1;
    push(lines[0], 0, 0, HINT_NORMAL, 0);
    wait_idle();
    drain_resources();
    injected_ue = 1'b0;

    // Nothing is left to report
    push(lines[0], 0, 0, HINT_NORMAL, 0);
    wait_idle();
  end
  if (err_seen != 8) fail($sformatf("%0d tag error events, expected 8", err_seen));
endtask

// Two and three bad ways in one set, repaired one per cycle by the shared corrector, with a
// read of another set issued right behind it. That set is clean in even rounds and has a
// correctable way of its own in odd rounds, so each op must be corrected with its own
// syndromes. Three-way rounds put an uncorrectable way between two correctable ones.
task automatic test_ecc_shared();
  line_addr_t lines [$];
  line_addr_t other [$];
  int         ways [3];
  int         bad;
  int         ue_way;
  int         low;
  int         other_way;
  stall_percent = 0;
  error_percent = 0;
  for (int round = 0; round < 8; round++) begin
    int set;
    int other_set;
    set = 80 + round;
    other_set = 300 + round;
    lines.delete();
    other.delete();
    lines_in_set(lines, set, 6, 13);
    lines_in_set(other, other_set, 3, 17);
    foreach (lines[index]) push(lines[index], round % 2, 1, HINT_NORMAL, 0);
    foreach (other[index]) push(other[index], 1, 1, HINT_NORMAL, 0);
    wait_idle();
    drain_resources();
    run_cycles(5);
    for (int index = 0; index < 3; index++) ways[index] = hit_way(lines[index+1]);
    bad = (round < 4) ? 2 : 3;
    ue_way = -1;
    low = WAYS;
    for (int index = 0; index < bad; index++) begin
      flip_tag_bit(set, ways[index], (round * 5 + index * 11) % TAG_ENTRY_W);
      if (ways[index] < low) low = ways[index];
    end
    if (bad == 3) begin
      // The middle way by number takes a second flip, seven bits above its first.
      for (int index = 0; index < 3; index++) begin
        int above;
        int below;
        above = 0;
        below = 0;
        for (int other_index = 0; other_index < 3; other_index++) begin
          if (ways[other_index] > ways[index]) above++;
          if (ways[other_index] < ways[index]) below++;
        end
        if (above == 1 && below == 1) begin
          ue_way = ways[index];
          flip_tag_bit(set, ue_way, ((round * 5 + index * 11) % TAG_ENTRY_W + 7) % TAG_ENTRY_W);
        end
      end
      model_tags[set][ue_way].valid = 1'b0;
    end
    injected_ue = ue_way >= 0;
    expect_errs.push_back('{set: set, way: (ue_way >= 0) ? ue_way : low,
                          kind: (ue_way >= 0) ? ERR_TAG_UE : ERR_TAG_CE});
    if (round % 2 == 1) begin
      other_way = hit_way(other[1]);
      flip_tag_bit(other_set, other_way, (round * 3 + 4) % TAG_ENTRY_W);
      expect_errs.push_back('{set: other_set, way: other_way, kind: ERR_TAG_CE});
    end
    gap_percent = 0;
    push(lines[0], 0, 0, HINT_NORMAL, 0);
    push(other[0], 0, 0, HINT_NORMAL, 0);
    wait_idle();
    drain_resources();
    if (expect_errs.size() != 0)
      fail($sformatf("round %0d: %0d error events missing", round, expect_errs.size()));
    expect_errs.delete();
    injected_ue = 1'b0;

    // The repaired sets hit cleanly and report nothing.
    push(lines[0], 0, 0, HINT_NORMAL, 0);
    push(other[0], 0, 0, HINT_NORMAL, 0);
    wait_idle();
  end
  if (err_seen != 12) fail($sformatf("%0d tag error events, expected 12", err_seen));
endtask

// Read hits spread over many sets
task automatic test_bandwidth();
  line_addr_t lines [$];
  int         start;
  int         hits_before;
  real        rate;
  stall_percent = 0;
  gap_percent = 0;
  for (int set = 0; set < 64; set++) lines.push_back(make_line(set * 16, 2));
  foreach (lines[index]) push(lines[index], 1, 1, HINT_NORMAL, 0);
  wait_idle();
  drain_resources();
  for (int count = 0; count < 2000; count++) push(lines[count%64], 0, 0, HINT_NORMAL, 0);
  start = cycle_count;
  hits_before = outcome_count[OUT_RD_HIT];
  wait_idle();
  rate = real'(outcome_count[OUT_RD_HIT] - hits_before) / real'(cycle_count - start);
  $display("read hits per cycle: %0.3f", rate);
  if (rate < 0.25) fail("read-hit rate below 0.25 line ops per cycle");
endtask

// Mixed hits and misses over 64 sets with the data path refusing half of the commits
task automatic test_held_t2();
  line_addr_t lines[$];
  stall_percent = 50;
  gap_percent = 0;
  mshr_limit = 8;
  wb_limit = 4;
  for (int set = 0; set < 64; set++) lines.push_back(make_line(set * 16, 2));
  for (int set = 0; set < 8; set++) lines_in_set(lines, 900 + set, 20);
  for (int count = 0; count < 3000; count++) begin
    push_random(lines, 3);
    if (pending.size() > 8) wait_idle_some(8);
  end
  wait_idle();
  drain_resources();
  $display("tag rereads for held T2 ops: %0d", rereads);
  if (rereads == 0) fail("no op was held in T2");
endtask

function automatic int parked_count();
  int count;
  count = 0;
  foreach (model_ops[key]) count += model_ops[key].parked;
  return count;
endfunction

// ORD-O1: a read right behind a write-around of its line waits for the B response.
task automatic test_ord_o1();
  line_addr_t line;
  gap_percent = 0;
  stall_percent = 0;
  for (int round = 0; round < 4; round++) begin
    line = make_line(5 + round, 1);
    wb_hold = 1'b1;
    push(line, 1, 0, HINT_NOALLOC, 1, 0, 0, 1);
    push(line, 0, 0, HINT_NORMAL, 2, 0, 1, 2);
    run_cycles(200);
    if (parked_count() != 1) fail("the read did not wait for the write-around");
    wb_hold = 1'b0;
    wait_idle();
  end
  drain_resources();
endtask

// ORD-O2: a partial write swept over the cycles around the install of its line.
task automatic test_ord_o2();
  line_addr_t line;
  gap_percent = 0;
  stall_percent = 0;
  error_percent = 0;
  fill_min = 40;
  fill_max = 40;
  for (int offset = 0; offset < 32; offset++) begin
    line = make_line(5, 1 + offset % 2);
    push(line, 0, 0, HINT_NORMAL, 1, 0, 0, 1);
    run_cycles(26 + offset);
    push(line, 1, 0, HINT_NORMAL, 2, 0, 1, 2);
    push(line, 0, 0, HINT_NORMAL, 2, 0, 1, 2);
    wait_idle();
    drain_resources();
  end
endtask

// ORD-O3: a read issued while a parked write of its line is still in T1-T4 parks behind it.
task automatic test_ord_o3();
  line_addr_t line;
  gap_percent = 0;
  stall_percent = 0;
  error_percent = 0;
  for (int round = 0; round < 4; round++) begin
    line = make_line(5, 1 + round);
    fill_min = 150;
    fill_max = 150;
    push(line, 0, 0, HINT_NOALLOC, 1, 0, 0, 1);
    run_cycles(10);
    fill_min = 10;
    fill_max = 20;
    push(line, 1, 0, HINT_NORMAL, 2, 0, 1, 2);
    run_cycles(2);
    push(line, 0, 0, HINT_NORMAL, 2, 0, 1, 2);
    run_cycles(40);
    if (parked_count() != 2) fail("the write and the read behind it did not both park");
    wait_idle();
    drain_resources();
  end
endtask

// ORD-L2: fifteen parked ops, then two reads in consecutive cycles.
task automatic test_ord_l2();
  line_addr_t line_a;
  line_addr_t line_c;
  gap_percent = 0;
  stall_percent = 0;
  wb_hold = 1'b1;
  line_a = make_line(5, 1);
  line_c = make_line(6, 1);
  for (int index = 0; index < WBS; index++) push(make_line(200 + index, 1), 1, 0, HINT_NOALLOC, 1);
  push(line_a, 1, 0, HINT_NOALLOC, 1, 0, 0, 1);
  push(line_c, 1, 0, HINT_NOALLOC, 2, 0, 1, 2);
  for (int index = 0; index < 13; index++) push(make_line(300 + index, 1), 1, 0, HINT_NOALLOC, 2);
  run_cycles(60);
  if (parked_count() != 15) fail($sformatf("%0d ops parked, expected 15", parked_count()));
  push(line_a, 0, 0, HINT_NORMAL, 1, 0, 0, 1);
  push(line_c, 0, 0, HINT_NORMAL, 2, 0, 1, 2);
  run_cycles(60);
  if (parked_count() != REPLAYS) fail("the read of A did not take the last replay entry");
  // The read of C is accepted into the landing, where it waits for a park credit.
  if (pending.size() == 0 && !(dut.u_issue.u_req_land.full_q && dut.u_issue.u_req_land.data_q.req.line == line_c))
    fail("the read of C was issued with no replay entry left");
  wb_hold = 1'b0;
  wait_idle();
  drain_resources();
endtask

// A read behind a full target list parks once and sleeps until its MSHR frees.
task automatic test_targets_full();
  line_addr_t line;
  int         parks;
  gap_percent = 0;
  stall_percent = 0;
  error_percent = 0;
  for (int round = 0; round < 4; round++) begin
    line = make_line(40 + round, 1);
    fill_min = 200;
    fill_max = 200;
    for (int index = 0; index < MSHR_TARGETS; index++) push(line, 0, 0, HINT_NORMAL, 0);
    run_cycles(20);
    parks = outcome_count[OUT_PARK];
    push(line, 0, 0, HINT_NORMAL, 0, 0, 1, 1);
    run_cycles(60);
    if (parked_count() != 1) fail("the read behind a full target list did not park");
    if (outcome_count[OUT_PARK] != parks + 1) begin
      fail($sformatf("%0d parks before the MSHR freed, expected 1", outcome_count[OUT_PARK] - parks
           ));
    end
    fill_min = 4;
    fill_max = 40;
    wait_idle();
    drain_resources();
  end
endtask

// MAINTENANCE STEP HELPERS
task automatic wait_maint(int limit = 40000);
  int start;
  start = cycle_count;
  while ((maint_queue.size() > 0 || maint_issued.size() > 0) && cycle_count - start < limit) step();
  if (maint_queue.size() > 0 || maint_issued.size() > 0) fail("maintenance steps never finished");
endtask

function automatic void push_walk(int set, bit urgent = 0, bit scrub = 0, int scrub_way = 0);
  maint_queue.push_back('{op: OP_WALK, set: SET_W'(set), urgent: urgent, scrub: scrub,
                        scrub_way: WAY_W'(scrub_way)});
endfunction

task automatic walk_pass(bit urgent = 0);
  for (int set = 0; set < SETS; set++) push_walk(set, urgent);
  wait_maint();
endtask

function automatic void push_flush(int set);
  maint_queue.push_back('{op: OP_FLUSH, set: SET_W'(set), default: '0});
endfunction

task automatic run_flush(flush_op_e op, flush_sel_e sel, int sets[$], int part = 0,
                         line_addr_t base = '0, line_addr_t lines = '0, bit [15:0] ways = '0);
  flush_sel = '{
    start: 1'b0,
    toggle: 1'b0,
    op: op,
    sel: sel,
    part: PART_W'(part),
    base: base,
    lines: lines,
    ways: ways
  };
  run_cycles(2);
  foreach (sets[index]) push_flush(sets[index]);
  wait_maint();
  flush_sel = '0;
endtask

// Stamp of a way as stored in the tag array
function automatic int ram_stamp(int set, int way);
  tag_entry_t   entry;
  logic [575:0] word;
  word  = tag_word(set);
  entry = tag_entry_t'(word[way*TAG_ENTRY_W+:TAG_DATA_W]);
  return int'(entry.key[1:0]);
endfunction

// Fill all 16 ways of a set with dirty lines of one partition, tags first_tag and up.
task automatic fill_set(int set, int part, int first_tag = 1, bit dirty = 1);
  for (int tag = first_tag; tag < first_tag + WAYS; tag++) begin
    push(make_line(set, tag), dirty, dirty, HINT_NORMAL, part);
  end
  wait_idle();
  drain_resources();
endtask

// One epoch step of a partition followed by a full walker pass, as slc_part allows.
task automatic epoch_and_pass(int part);
  step_epoch(part);
  walk_pass();
endtask

// DECAY TESTS
// Victim order: an invalid way first, then the lowest dead way, then PLRU.
// The touch order leaves PLRU pointing into ways 12-15, away from the lowest dead way.
task automatic test_decay_victim();
  int         set;
  int         touched [$];
  line_addr_t line;
  bit [15:0]  masks [PARTS];
  stall_percent = 0;
  error_percent = 0;
  set = 20;
  touched = '{8, 9, 10, 11, 0, 1, 2, 3};
  set_decay(1, 1, 1);
  fill_set(set, 1);
  epoch_and_pass(1);
  epoch_and_pass(1);
  foreach (touched[index]) push(model_tags[set][touched[index]].line, 0, 0, HINT_NORMAL, 1);
  wait_idle();
  epoch_and_pass(1);

  // Ways 4-7 and 12-15 are three epochs old, the others were touched one epoch ago.
  if (HasStamp) begin
    for (int way = 0; way < WAYS; way++) begin
      if (ram_stamp(set, way) != ((way % 8) < 4 ? 2 : 0)) fail($sformatf("stamp of way %0d", way));
    end
  end
  if (model_plru_victim(16'hFFFF, model_plru[set]) < 12)
    fail("PLRU does not point into ways 12-15");
  run_flush(FLUSH_INV, SEL_WAY, '{set}, 0, '0, '0, 16'h0020);
  if (model_tags[set][5].valid) fail("way 5 was not dropped");
  line = make_line(set, 100);
  push(line, 0, 0, HINT_NORMAL, 1);
  wait_idle();
  if (hit_way(line) != 5) fail($sformatf("invalid way 5 not chosen, got %0d", hit_way(line)));
  line = make_line(set, 101);
  push(line, 0, 0, HINT_NORMAL, 2);
  wait_idle();
  if (HasStamp && hit_way(line) != 4)
    fail($sformatf("dead way 4 not chosen, got %0d", hit_way(line)));

  // With the dead ways outside the mask the choice falls to PLRU.
  masks_all(masks, 16'hFFFF);
  masks[2] = 16'h0F0F;
  set_masks(masks);
  line = make_line(set, 102);
  push(line, 0, 0, HINT_NORMAL, 2);
  wait_idle();
  drain_resources();
  if (outcome_count[OUT_RD_MISS] < 3) fail("the misses did not allocate");
endtask

// A partition with decay off never has dead lines, nor one that is not armed.
task automatic test_decay_off();
  int         set;
  line_addr_t line;
  int         want;
  stall_percent = 0;
  error_percent = 0;
  set = 30;
  set_decay(2, 0, 1);
  fill_set(set, 2);
  for (int count = 0; count < 3; count++) epoch_and_pass(2);
  want = model_plru_victim(16'hFFFF, model_plru[set]);
  line = make_line(set, 200);
  push(line, 0, 0, HINT_NORMAL, 2);
  wait_idle();
  if (hit_way(line) != want)
    fail($sformatf("decay off: way %0d, PLRU way %0d", hit_way(line), want));

  // Decay on but not armed: still PLRU
  set_decay(2, 1, 0);
  want = model_plru_victim(16'hFFFF, model_plru[set]);
  line = make_line(set, 201);
  push(line, 0, 0, HINT_NORMAL, 2);
  wait_idle();
  if (hit_way(line) != want)
    fail($sformatf("not armed: way %0d, PLRU way %0d", hit_way(line), want));

  // Armed: the lowest line stamped in epoch 0 is dead under view 3
  set_decay(2, 1, 1);
  want = -1;
  for (int way = WAYS - 1; way >= 0; way--) if (model_tags[set][way].stamp == 0) want = way;
  if (!HasStamp) want = model_plru_victim(16'hFFFF, model_plru[set]);
  line = make_line(set, 202);
  push(line, 0, 0, HINT_NORMAL, 2);
  wait_idle();
  if (hit_way(line) != want) fail($sformatf("armed: way %0d, expected %0d", hit_way(line), want));
  drain_resources();
endtask

// Lines touched in every epoch stay live, the one line left alone dies and stays dead.
// Without the walker's restamp its stamp would alias back to live after four steps.
task automatic test_decay_alias();
  int         set;
  int         epoch;
  int         stamp;
  line_addr_t line;
  stall_percent = 0;
  error_percent = 0;
  set = 40;
  set_decay(1, 1, 1);
  fill_set(set, 1);
  for (int round = 1; round <= 8; round++) begin
    for (int way = 1; way < WAYS; way++) push(model_tags[set][way].line, 0, 0, HINT_NORMAL, 1);
    wait_idle();
    epoch_and_pass(1);
    epoch = round % 4;
    if (HasStamp) begin
      stamp = ram_stamp(set, 0);
      if (round >= 3 && 2'(epoch - stamp) != 2'd3) begin
        fail($sformatf(
             "step %0d: untouched line stamp %0d is not dead under epoch %0d", round, stamp, epoch
             ));
      end
      if (round < 3 && stamp != 0) fail($sformatf("step %0d: untouched stamp %0d", round, stamp));
      for (int way = 1; way < WAYS; way++) begin
        if (2'(epoch - ram_stamp(set, way)) != 2'd1)
          fail($sformatf("step %0d: way %0d stamp", round, way));
      end
    end
  end
  line = make_line(set, 300);
  push(line, 0, 0, HINT_NORMAL, 3);
  wait_idle();
  if (HasStamp && hit_way(line) != 0)
    fail($sformatf("dead way 0 not chosen, got %0d", hit_way(line)));
  drain_resources();
endtask

// A hit on a stale stamp writes the set, unless the owner has decay off.
task automatic test_decay_stale_hit();
  line_addr_t lines [$];
  int         set;
  stall_percent = 0;
  error_percent = 0;
  set = 50;
  set_decay(1, 1, 1);
  lines_in_set(lines, set, 4, 9);
  push(lines[0], 1, 1, HINT_NORMAL, 1);
  push(lines[1], 0, 0, HINT_NORMAL, 1);
  push(lines[2], 1, 1, HINT_NORMAL, 2);
  push(lines[3], 0, 0, HINT_NORMAL, 1);
  wait_idle();
  drain_resources();
  epoch_and_pass(1);
  step_epoch(2);
  walk_pass();
  run_cycles(10);
  push(lines[0], 0, 0, HINT_NORMAL, 1);
  push(lines[1], 1, 0, HINT_NORMAL, 1);
  push(lines[2], 0, 0, HINT_NORMAL, 2);
  push(lines[3], 0, 0, HINT_NORMAL, 3);
  wait_idle();
  drain_resources();
  run_cycles(10);
  if (HasStamp) begin
    if (ram_stamp(set, hit_way(lines[0])) != 1)
      fail("read hit on a dirty line kept its stale stamp");
    if (ram_stamp(set, hit_way(lines[1])) != 1) fail("write hit kept its stale stamp");
    if (ram_stamp(set, hit_way(lines[2])) != 0) fail("decay-off line was restamped");
    if (ram_stamp(set, hit_way(lines[3])) != 1)
      fail("hit by another partition kept the stale stamp");
  end
endtask

// Random traffic on decaying partitions, with epochs stepping and passes under load.
// Each round works on a small moving window of lines, so lines left behind stay long
// enough to die and are then evicted.
task automatic test_decay_random();
  line_addr_t pool [3][$];
  line_addr_t lines [$];
  bit [15:0]  masks [PARTS];
  for (int set = 0; set < 3; set++) lines_in_set(pool[set], 1 + set * 300, 48, 5);
  mshr_limit = 8;
  wb_limit = 6;
  stall_percent = 10;
  gap_percent = 40;
  set_decay(0, 1, 1);
  set_decay(1, 1, 0);
  masks_all(masks, 16'hFFFF);
  masks[0] = 16'h0FFF;
  masks[1] = 16'hFF00;
  set_masks(masks);
  for (int round = 0; round < 14; round++) begin
    lines.delete();
    for (int set = 0; set < 3; set++) begin
      for (int index = 0; index < 6; index++) lines.push_back(pool[set][(round*3+index)%48]);
    end
    for (int count = 0; count < 250; count++) begin
      push_random(lines, 3);
      if (pending.size() > 8) wait_idle_some(8);
      if (count == 100) begin
        for (int set = 0; set < SETS; set++) push_walk(set, set % 3 == 0);
      end
    end
    wait_idle();
    wait_maint();
    step_epoch(0);
    step_epoch(1);
    if (round == 5) set_decay(1, 1, 1);
    if (round == 11) set_decay(0, 0, 0);
  end
  for (int set = 0; set < SETS; set++) push_walk(set);
  wait_maint();
  wait_idle();
  drain_resources();
  if (HasStamp && walk_zero_commits != 15) fail($sformatf("%0d passes", walk_zero_commits));
  if (HasStamp && dead_victims == 0) fail("no dead line was evicted");
endtask

// WALK STEP TESTS
// A scrub is queued only for a valid way that is not fill-pending.
task automatic test_walk_scrub();
  int set;
  int walks_before;
  int want;
  stall_percent = 0;
  error_percent = 0;
  set = 60;
  for (int tag = 1; tag <= 10; tag++) push(make_line(set, tag), 1, 1, HINT_NORMAL, 0);
  wait_idle();
  drain_resources();
  run_flush(FLUSH_INV, SEL_WAY, '{set}, 0, '0, '0, 16'h0006);
  // Way 1 gets a fill that stays pending.
  fill_min = 3000;
  fill_max = 3000;
  push(make_line(set, 50), 0, 0, HINT_NORMAL, 0);
  wait_idle();
  if (hit_way(make_line(set, 50)) != 1) fail("the pending fill did not take way 1");
  want = 0;
  for (int way = 0; way < WAYS; way++) begin
    if (model_tags[set][way].valid && way != 1) want++;
  end
  walks_before = outcome_count[OUT_WALK];
  for (int way = 0; way < WAYS; way++) push_walk(set, way % 2, 1, way);
  push_walk(set + 1, 0, 0, 0);
  wait_maint();
  if (outcome_count[OUT_WALK] - walks_before != 17) fail("walk steps missing");
  if (walk_scrubs != want) fail($sformatf("%0d scrubs queued, expected %0d", walk_scrubs, want));
  fill_min = 4;
  fill_max = 40;
  wait_idle();
  drain_resources();
endtask

// Initialization leaves every PLRU word cleared. No victim choice depends on the
// words before their first touch, so the array is read through the back door.
task automatic test_init();
  int dirty_words;
  run_cycles(20);
  dirty_words = 0;
  for (int set = 0; set < SETS; set++) begin
    if (dut.u_store.u_plru_ram.memory_q[set] != '0) dirty_words++;
  end
  if (dirty_words != 0)
    fail($sformatf("%0d PLRU words not cleared by initialization", dirty_words));
endtask

// New requests keep the slot from walk steps on schedule, urgent steps go first.
task automatic test_walk_priority();
  line_addr_t lines [$];
  int         walks_before;
  stall_percent = 0;
  gap_percent = 0;
  for (int set = 0; set < 64; set++) lines.push_back(make_line(set * 16 + 1, 2));
  foreach (lines[index]) push(lines[index], 1, 1, HINT_NORMAL, 0);
  wait_idle();
  drain_resources();
  for (int count = 0; count < 1000; count++) push(lines[count%64], 0, 0, HINT_NORMAL, 0);
  run_cycles(20);
  walks_before = outcome_count[OUT_WALK];
  for (int set = 0; set < 50; set++) push_walk(set * 16 + 3);
  run_cycles(400);
  if (outcome_count[OUT_WALK] != walks_before) fail("a walk step on schedule took a request slot");
  // The walker falls behind: its steps turn urgent and take the slots ahead of requests.
  foreach (maint_queue[index]) maint_queue[index].urgent = 1'b1;
  run_cycles(150);
  if (pending.size() == 0) fail("the request stream ended too early");
  if (outcome_count[OUT_WALK] - walks_before != 50) fail("urgent walk steps did not go ahead");
  wait_idle();
  wait_maint();
endtask

// The last walk step of a pass lands on schedule under a request stream, with no step behind
// it. It goes ahead of the requests once the walker shows urgency with no step on offer.
task automatic test_walk_last();
  line_addr_t lines [$];
  int         walks_before;
  stall_percent = 0;
  gap_percent = 0;
  for (int set = 0; set < 64; set++) lines.push_back(make_line(set * 16 + 1, 2));
  foreach (lines[index]) push(lines[index], 1, 1, HINT_NORMAL, 0);
  wait_idle();
  drain_resources();
  for (int count = 0; count < 1000; count++) push(lines[count%64], 0, 0, HINT_NORMAL, 0);
  run_cycles(20);
  walks_before = outcome_count[OUT_WALK];
  push_walk(SETS - 1);
  run_cycles(200);
  if (maint_queue.size() != 0 || !dut.u_issue.maint_landed) fail("the walk step did not land");
  if (outcome_count[OUT_WALK] != walks_before) fail("a walk step on schedule took a request slot");
  walker_behind = 1'b1;
  run_cycles(20);
  if (pending.size() == 0) fail("the request stream ended too early");
  if (outcome_count[OUT_WALK] - walks_before != 1)
    fail("the landed walk step stayed behind the requests after the walker fell behind");
  walker_behind = 1'b0;
  wait_idle();
  wait_maint();
endtask

// WALK STEPS AHEAD OF REQUESTS
// Each trial walks one set and sends one request of that set 1 to 8 cycles behind the step.
// The request must commit as if it had read the set after the step's write.
typedef enum int {
  BEHIND_READ_OLD,
  BEHIND_READ_DYING,
  BEHIND_READ_LIVE,
  BEHIND_READ_MISS,
  BEHIND_WRITE_OLD,
  BEHIND_WRITE_LIVE,
  BEHIND_WRITE_MISS
} behind_e;

int touch_epoch[SETS][WAYS];  // epoch of the last touch of each way under test

// A random way of the set whose last touch fell in one of the epochs flagged
function automatic int pick_way(int set, bit [3:0] epochs);
  int ways[$];
  for (int way = 0; way < WAYS; way++) if (epochs[touch_epoch[set][way]]) ways.push_back(way);
  if (ways.size() == 0) return -1;
  return ways[$urandom%ways.size()];
endfunction

// Point the PLRU word of a set at one way, in the array and in the model
function automatic void aim_plru(int set, int way);
  bit [14:0] bits;
  int low, high, node, middle;
  bits = '0;
  low = 0;
  high = 16;
  node = 0;
  while (high - low > 1) begin
    middle = (low + high) / 2;
    bits[node] = way >= middle;
    if (way >= middle) begin
      low  = middle;
      node = 2 * node + 2;
    end else begin
      high = middle;
      node = 2 * node + 1;
    end
  end
  model_plru[set] = bits;
  dut.u_store.u_plru_ram.memory_q[set] = bits;
  if (model_plru_victim(16'hFFFF, bits) != way) fail($sformatf("PLRU not aimed at way %0d", way));
endfunction

// Issue a walk step of the set alone, then the request the given number of cycles later.
task automatic walk_then_request(int set, int delay, line_addr_t line, bit write, bit full,
                                 int part);
  push_walk(set);
  while (maint_queue.size() != 0) step();
  repeat (delay - 1) step();
  push(line, write, full, HINT_NORMAL, part);
  wait_idle();
  wait_maint();
  drain_resources();
  run_cycles(4);
endtask

function automatic outcome_e behind_outcome(behind_e kind);
  case (kind)
    BEHIND_READ_MISS:  return OUT_RD_MISS;
    BEHIND_WRITE_OLD, BEHIND_WRITE_LIVE: return OUT_WR_HIT;
    BEHIND_WRITE_MISS: return OUT_WR_MISS_FULL;
    default:           return OUT_RD_HIT;
  endcase
endfunction

// Every set under test is full of partition 1 lines whose last touch fell in epoch 0, 1, 2 or
// 3. In the pass of epoch 0 the step restamps the epoch 0 lines to 1, which stay dead, and
// moves the view so that the epoch 1 lines turn dead as well. Misses at odd delays find only
// restamped dead ways, the others also dying ones. PLRU is aimed at a live way before a miss.
task automatic test_walk_restamp_behind();
  int sets[$];
  bit dying[$];
  int next_walk;
  int old_victims;
  int dying_victims;
  stall_percent = 0;
  gap_percent = 0;
  error_percent = 0;
  set_decay(1, 1, 1);
  for (int trial = 0; trial < 56; trial++) begin
    behind_e kind;
    kind = behind_e'(trial % 7);
    sets.push_back(8 + 17 * trial);
    dying.push_back(!(kind inside {BEHIND_READ_MISS, BEHIND_WRITE_MISS} && (trial / 7) % 2 == 0));
  end

  // Fill in epoch 0
  foreach (sets[index]) begin
    for (int tag = 1; tag <= WAYS; tag++) begin
      push(make_line(sets[index], tag), $urandom % 2, 1, HINT_NORMAL, 1);
    end
    wait_idle_some(16);
  end
  wait_idle();
  drain_resources();

  // Touch epochs
  foreach (sets[index]) begin
    int epochs[$];
    int other;
    int swap;
    if (dying[index]) epochs = '{0, 0, 1, 1, 2, 2, 3, 3};
    else epochs = '{0, 0, 2, 2, 3, 3};
    while (epochs.size() < WAYS) begin
      if (dying[index]) epochs.push_back(int'($urandom % 4));
      else epochs.push_back(int'($urandom % 3) == 0 ? 0 : int'($urandom % 2) + 2);
    end
    for (int way = WAYS - 1; way > 0; way--) begin
      other = int'($urandom % (way + 1));
      swap = epochs[way];
      epochs[way] = epochs[other];
      epochs[other] = swap;
    end
    for (int way = 0; way < WAYS; way++) touch_epoch[sets[index]][way] = epochs[way];
  end
  for (int epoch = 1; epoch < 4; epoch++) begin
    epoch_and_pass(1);
    foreach (sets[index]) begin
      for (int way = 0; way < WAYS; way++) begin
        if (touch_epoch[sets[index]][way] == epoch)
          push(model_tags[sets[index]][way].line, 0, 0, HINT_NORMAL, 1);
      end
    end
    wait_idle();
  end
  drain_resources();
  foreach (sets[index]) begin
    for (int way = 0; way < WAYS; way++) begin
      if (model_tags[sets[index]][way].stamp != touch_epoch[sets[index]][way])
        fail($sformatf(
             "set %0d way %0d: stamp %0d before the restamping pass",
             sets[index],
             way,
             model_tags[sets[index]][way].stamp
             ));
    end
  end

  // Restamping pass, one trial per set
  step_epoch(1);
  next_walk = 0;
  old_victims = 0;
  dying_victims = 0;
  foreach (sets[trial]) begin
    behind_e    kind;
    int         set;
    int         delay;
    int         target;
    int         restamped;
    int         restamps_before;
    int         outcomes_before;
    int         way;
    line_addr_t line;
    bit         write;
    outcome_e   outcome;
    kind  = behind_e'(trial % 7);
    delay = 1 + trial / 7;
    set   = sets[trial];
    for (; next_walk < set; next_walk++) push_walk(next_walk);
    next_walk = set + 1;
    wait_maint();
    run_cycles(4);

    // Request and its expected way
    write = kind inside {BEHIND_WRITE_OLD, BEHIND_WRITE_LIVE, BEHIND_WRITE_MISS};
    case (kind)
      BEHIND_READ_OLD, BEHIND_WRITE_OLD: target = pick_way(set, 4'b0001);
      BEHIND_READ_DYING: target = pick_way(set, 4'b0010);
      BEHIND_READ_LIVE, BEHIND_WRITE_LIVE: target = pick_way(set, 4'b1100);
      default: begin
        target = -1;
        for (int index = WAYS - 1; index >= 0; index--) begin
          if (touch_epoch[set][index] < 2) target = index;
        end
        aim_plru(set, pick_way(set, 4'b1100));
      end
    endcase
    line = (kind inside {BEHIND_READ_MISS, BEHIND_WRITE_MISS}) ? make_line(set, 100) :
      model_tags[set][target].line;
    restamped = 0;
    for (int index = 0; index < WAYS; index++) if (touch_epoch[set][index] == 0) restamped++;

    restamps_before = walk_restamps;
    outcome = behind_outcome(kind);
    outcomes_before = outcome_count[outcome];
    walk_then_request(set, delay, line, write, kind == BEHIND_WRITE_MISS, 1);

    // Outcome, way and stamps
    if (walk_restamps - restamps_before != restamped) begin
      fail($sformatf(
           "set %0d: walk step restamped %0d lines, expected %0d",
           set,
           walk_restamps - restamps_before,
           restamped
           ));
    end
    if (outcome_count[outcome] - outcomes_before != 1)
      fail($sformatf("set %0d %s: no %s committed", set, kind.name(), outcome.name()));
    way = hit_way(line);
    if (way != target)
      fail($sformatf("set %0d %s: way %0d, expected %0d", set, kind.name(), way, target));
    if (kind inside {BEHIND_READ_MISS, BEHIND_WRITE_MISS}) begin
      if (touch_epoch[set][target] == 0) old_victims++;
      else dying_victims++;
    end
    for (int index = 0; index < WAYS; index++) begin
      int want;
      int stamp;
      want = (index == way) ? 0 : (touch_epoch[set][index] == 0) ? 1 : touch_epoch[set][index];
      stamp = ram_stamp(set, index);
      if (stamp != want)
        fail($sformatf(
             "set %0d %s delay %0d: way %0d stamp %0d, expected %0d",
             set,
             kind.name(),
             delay,
             index,
             stamp,
             want
             ));
    end
    check_tag_array();
  end
  for (; next_walk < SETS; next_walk++) push_walk(next_walk);
  wait_maint();
  $display("restamp trials %0d, walk restamps %0d, miss victims %0d restamped and %0d dying",
           sets.size(), walk_restamps, old_victims, dying_victims);
  if (old_victims == 0 || dying_victims == 0) fail("no miss chose a restamped or a dying way");
endtask

// A correctable error planted in one way, then a walk step of the set and one request of it.
// Misses at even delays find the PLRU victim in the bad way. The step rewrites and reports the
// error, so the request must report nothing.
task automatic test_walk_error_behind();
  int sets[$];
  stall_percent = 0;
  gap_percent = 0;
  error_percent = 0;
  for (int trial = 0; trial < 48; trial++) sets.push_back(5 + 19 * trial);
  foreach (sets[index]) begin
    for (int tag = 1; tag <= WAYS; tag++) begin
      push(make_line(sets[index], tag), $urandom % 2, 1, HINT_NORMAL, 0);
    end
    wait_idle_some(16);
  end
  wait_idle();
  drain_resources();
  run_cycles(4);

  foreach (sets[trial]) begin
    int         kind;
    int         set;
    int         delay;
    int         bad;
    int         other;
    int         flipped;
    int         pulses_before;
    int         seen_before;
    int         outcomes_before;
    outcome_e   outcome;
    line_addr_t line;
    bit         write;
    kind  = trial % 6;
    delay = 1 + trial / 6;
    set   = sets[trial];
    bad   = int'($urandom % WAYS);
    if (kind >= 4 && delay % 2 == 0) bad = model_plru_victim(16'hFFFF, model_plru[set]);
    other = (bad + 1 + int'($urandom % (WAYS - 1))) % WAYS;
    write = kind % 2 == 1;
    case (kind)
      0, 1: begin
        line = model_tags[set][bad].line;
        outcome = write ? OUT_WR_HIT : OUT_RD_HIT;
      end
      2, 3: begin
        line = model_tags[set][other].line;
        outcome = write ? OUT_WR_HIT : OUT_RD_HIT;
      end
      default: begin
        line = make_line(set, 100);
        outcome = write ? OUT_WR_MISS_FULL : OUT_RD_MISS;
      end
    endcase
    flipped = int'($urandom % TAG_ENTRY_W);
    flip_tag_bit(set, bad, flipped);
    expect_err_set  = set;
    expect_err_way  = bad;
    expect_err_kind = ERR_TAG_CE;
    injected_ue     = 1'b0;

    pulses_before   = err_pulses;
    seen_before     = err_seen;
    outcomes_before = outcome_count[outcome];
    walk_then_request(set, delay, line, write, kind >= 4, 0);

    if (err_pulses - pulses_before != 1 || err_seen - seen_before != 1) begin
      fail($sformatf(
           "set %0d way %0d bit %0d, request %s delay %0d: %0d tag error events",
           set,
           bad,
           flipped,
           outcome.name(),
           delay,
           err_pulses - pulses_before
           ));
    end else if (err_op != OP_WALK) begin
      fail($sformatf("set %0d: tag error reported by %s", set, err_op.name()));
    end
    if (outcome_count[outcome] - outcomes_before != 1)
      fail($sformatf("set %0d: no %s committed", set, outcome.name()));
    if (hit_way(line) < 0) fail($sformatf("set %0d: line %h not resident", set, line));
    check_tag_array();
  end
  $display("error trials %0d, tag error events %0d", sets.size(), err_pulses);
endtask

// FLUSH TESTS
// Four sets of mixed lines: partitions 0-3, dirty and clean.
task automatic fill_flush_sets(int sets[$]);
  error_percent = 0;
  foreach (sets[index]) begin
    for (int tag = 1; tag <= 14; tag++) begin
      push(make_line(sets[index], tag * 37), $urandom % 2, 1, HINT_NORMAL, int'($urandom % 4));
    end
  end
  wait_idle();
  drain_resources();
endtask

function automatic int matching_lines(int sets[$], bit clean_op);
  int count;
  count = 0;
  foreach (sets[index]) begin
    for (int way = 0; way < WAYS; way++) begin
      if (model_tags[sets[index]][way].valid && flush_selects(
          sets[index], way
        ) && (!clean_op || model_tags[sets[index]][way].dirty)) begin
        count++;
      end
    end
  end
  return count;
endfunction

task automatic flush_each_selector(flush_op_e op);
  int         sets [$];
  line_addr_t first;
  int         left;
  stall_percent = 10;
  sets = '{70, 71, 72, 73};
  for (int round = 0; round < 3; round++) begin
    fill_flush_sets(sets);
    first = model_tags[71][3].line;
    case (round)
      0: run_flush(op, SEL_PART, sets, 2);
      1: run_flush(op, SEL_RANGE, sets, 0, first, 34'h0_0010_0000);
      default: run_flush(op, SEL_WAY, sets, 0, '0, '0, 16'hA5C3);
    endcase
    flush_sel.op = op;
    flush_sel.sel = flush_sel_e'(round);
    flush_sel.part = 2;
    flush_sel.base = first;
    flush_sel.lines = 34'h0_0010_0000;
    flush_sel.ways = 16'hA5C3;
    left = matching_lines(sets, op == FLUSH_CLEAN);
    flush_sel = '0;
    if (left != 0) fail($sformatf("%s round %0d: %0d matching lines left", op.name(), round, left));
    drain_resources();
  end
  if (outcome_count[OUT_FLUSH_CLEAN] + outcome_count[OUT_FLUSH_INV] == 0) fail("nothing flushed");
endtask

task automatic test_flush_clean();
  flush_each_selector(FLUSH_CLEAN);
  if (outcome_count[OUT_FLUSH_INV] != 0) fail("CLEAN dropped a line");
endtask

task automatic test_flush_inv();
  flush_each_selector(FLUSH_INV);
  if (outcome_count[OUT_FLUSH_CLEAN] != 0) fail("INV cleaned a line");
endtask

task automatic test_flush_clean_inv();
  flush_each_selector(FLUSH_CLEAN_INV);
endtask

// Range edges: the base line is in, the line at base + size is out, size 0 selects nothing
// and a range past the top of the address space is cut there.
task automatic test_flush_range();
  line_addr_t lines [$];
  line_addr_t sorted [$];
  int         set;
  set = 80;
  stall_percent = 0;
  error_percent = 0;
  for (int tag = 0; tag < 15; tag++) lines.push_back(make_line(set, tag * 1001 + 7));
  lines.push_back(make_line(set, (1 << tag_width(HasStamp ? VARIANT_SLC8 : VARIANT_SLC2)) - 1));
  foreach (lines[index]) push(lines[index], index % 2, 1, HINT_NORMAL, 0);
  wait_idle();
  drain_resources();
  sorted = lines;
  sorted.sort();

  run_flush(FLUSH_INV, SEL_RANGE, '{set}, 0, sorted[0], '0);
  foreach (sorted[index]) if (hit_way(sorted[index]) < 0) fail("size 0 dropped a line");

  run_flush(FLUSH_INV, SEL_RANGE, '{set}, 0, sorted[3], sorted[6] - sorted[3]);
  foreach (sorted[index]) begin
    if ((hit_way(sorted[index]) < 0) != (index >= 3 && index < 6)) begin
      fail($sformatf("range [3, 6): line %0d held %b", index, hit_way(sorted[index]) >= 0));
    end
  end

  run_flush(FLUSH_CLEAN_INV, SEL_RANGE, '{set}, 0, sorted[8] + 1'b1, sorted[9] - sorted[8]);
  if (hit_way(sorted[8]) < 0) fail("the line just below the base was dropped");
  if (hit_way(sorted[9]) >= 0) fail("the last line of the range was kept");

  run_flush(FLUSH_INV, SEL_RANGE, '{set}, 0, sorted[14], '1);
  if (hit_way(sorted[14]) >= 0 || hit_way(sorted[15]) >= 0) fail("range past the top kept a line");
  if (hit_way(sorted[13]) < 0) fail("range past the top dropped a lower line");
  drain_resources();
endtask

// A write-back entry is needed and none is free: the step skips and asks again.
task automatic test_flush_nowb();
  int set;
  int again_before;
  set = 90;
  stall_percent = 0;
  error_percent = 0;
  for (int tag = 1; tag <= 6; tag++) push(make_line(set, tag), 1, 1, HINT_NORMAL, 1);
  push(make_line(set, 7), 0, 0, HINT_NORMAL, 1);
  wait_idle();
  drain_resources();
  wb_limit = 1;
  wb_hold = 1'b1;
  push(make_line(set + 1, 3), 1, 0, HINT_NOALLOC, 0);
  wait_idle();
  flush_sel = '{
    start: 1'b0,
    toggle: 1'b0,
    op: FLUSH_CLEAN,
    sel: SEL_PART,
    part: 1,
    base: '0,
    lines: '0,
    ways: '0
  };
  run_cycles(2);
  again_before = flush_again;
  push_flush(set);
  run_cycles(200);
  if (flush_again - again_before < 10) fail("the step did not skip and ask again");
  if (outcome_count[OUT_FLUSH_CLEAN] != 0) fail("a line was cleaned with no write-back entry");
  wb_hold = 1'b0;
  wait_maint();
  flush_sel = '0;
  if (outcome_count[OUT_FLUSH_CLEAN] != 6)
    fail($sformatf("%0d lines cleaned, expected 6", outcome_count[OUT_FLUSH_CLEAN]));
  drain_resources();
endtask

// REWRITE TESTS
function automatic void push_rcw(line_addr_t line, int way);
  rcw_queue.push_back('{set: SET_W'(set_index(line)), way: WAY_W'(way), line: line});
endfunction

task automatic wait_rcw(int limit = 20000);
  int start;
  start = cycle_count;
  while ((rcw_queue.size() > 0 || rcw_issued.size() > 0) && cycle_count - start < limit) step();
  if (rcw_queue.size() > 0 || rcw_issued.size() > 0) fail("rewrites never committed");
endtask

// A rewrite commits OUT_RCW only while its way holds its line. The line leaves ahead of the
// rewrite by an eviction, by a flush step and by a random stream of ops on its set.
task automatic test_rcw();
  int         set;
  int         way;
  line_addr_t line;
  line_addr_t lines[$];
  stall_percent = 0;
  error_percent = 0;
  set = 200;
  for (int tag = 1; tag <= WAYS; tag++) push(make_line(set, tag), 1, 1, HINT_NORMAL, 0);
  wait_idle();
  drain_resources();

  // Held lines, another way of the set, and a line never cached
  for (way = 0; way < 4; way++) push_rcw(model_line(set, way), way);
  push_rcw(model_line(set, 6), 5);
  push_rcw(make_line(set + 1, 40), 3);
  wait_rcw();
  if (outcome_count[OUT_RCW] != 4 || rcw_skips != 2) fail("directed rewrites");

  // The PLRU victim is evicted by a write miss issued just before its rewrite.
  way = model_plru_victim(16'hFFFF, model_plru[set]);
  line = model_line(set, way);
  push(make_line(set, 100), 1, 1, HINT_NORMAL, 0);
  while (pending.size() > 0) step();
  push_rcw(line, way);
  wait_rcw();
  wait_idle();
  if (rcw_skips != 3) fail("rewrite of an evicted line did not skip");

  // A flush step drops the line just before its rewrite.
  way = 9;
  line = model_line(set, way);
  flush_sel = '{
    start: 1'b0,
    toggle: 1'b0,
    op: FLUSH_INV,
    sel: SEL_WAY,
    part: '0,
    base: '0,
    lines: '0,
    ways: 16'h0200
  };
  run_cycles(2);
  push_flush(set);
  while (maint_queue.size() > 0) step();
  push_rcw(line, way);
  wait_rcw();
  wait_maint();
  flush_sel = '0;
  if (rcw_skips != 4) fail("rewrite of a flushed line did not skip");
  drain_resources();

  // Random ops on 24 lines of the set, with rewrites of held and departed lines among them
  error_percent = 5;
  stall_percent = 10;
  lines_in_set(lines, set, 24, 1);
  for (int count = 0; count < 3000; count++) begin
    if (pending.size() < 4) push_random(lines, 4);
    if ($urandom % 8 == 0) begin
      line = lines[$urandom%lines.size()];
      way = hit_way(line);
      push_rcw(line, (way >= 0 && $urandom % 4 != 0) ? way : int'($urandom % WAYS));
    end
    step();
  end
  wait_rcw();
  wait_idle();
  drain_resources();
  $display("rewrites: %0d committed OUT_RCW, %0d skipped", outcome_count[OUT_RCW], rcw_skips);
  if (landed_rcw == 0) fail("no rewrite waited in its landing");
endtask

// Read hits on lines in place, mixed with misses, writes, exclusive reads and walk steps,
// under data stalls that hold ops in T4. The launch of every commit is checked by the model.
task automatic test_launch();
  line_addr_t lines[$];
  line_addr_t line;
  for (int set = 0; set < 8; set++) lines_in_set(lines, 500 + set * 3, 6, 20);
  foreach (lines[index]) push(lines[index], 0, 0, HINT_NORMAL, 0);
  wait_idle();
  drain_resources();
  for (int set = 0; set < 8; set++) lines_in_set(lines, 500 + set * 3, 2, 40);
  stall_percent = 30;
  gap_percent = 20;
  for (int count = 0; count < 3000; count++) begin
    push_random(lines, 2);
    if (count % 200 == 0) push_walk(500 + (count / 200) % 24);
    // A read right behind the miss of its line finds the new tag and merges.
    if (count % 100 == 50) begin
      line = make_line(500 + ($urandom % 8) * 3, 100 + count);
      push(line, 0, 0, HINT_NORMAL, 0);
      push(line, 0, 0, HINT_NORMAL, 0, 0, 1, 1);
    end
    if (pending.size() > 8) wait_idle_some(8);
  end
  wait_idle();
  drain_resources();
  if (launch_hits < 500) fail($sformatf("only %0d read hits launched", launch_hits));
  if (launch_beats[0] == 0 || launch_beats[1] == 0) fail("launches did not use both beats");
  if (launch_stalled == 0) fail("no launch in a stalled T4 cycle");
  if (launch_commits == launch_hits) fail("no launched read went another way than a hit");
endtask

// KEPT WRITE-BACK ENTRY TESTS
// Sets 600 to 607 are filled with dirty lines, so every allocating miss there evicts a dirty
// victim. Both write-back entries the bench offers are then taken by write-arounds that the
// bench does not release.
task automatic keep_setup();
  keep_mode = 1'b1;
  flush_revisit = 1'b0;
  stall_percent = 0;
  error_percent = 0;
  gap_percent = 0;
  for (int set = 600; set < 608; set++) fill_set(set, 0, 1, 1);
  wb_limit = 2;
  wb_hold = 1'b1;
  push(make_line(700, 1), 1, 0, HINT_NOALLOC, 0);
  push(make_line(701, 1), 1, 0, HINT_NOALLOC, 0);
  wait_idle();
endtask

// Stash writes with dirty victims, issued one per cycle, that reach T4 while the kept entry
// waits for its owner
function automatic void push_stash_stream(int count, int first_tag);
  for (int index = 0; index < count; index++) begin
    push(make_line(601 + index % 7, first_tag + index), 1, 1, HINT_STASH, 0);
  end
endfunction

// Checks that the tag pipeline's candidate for a kept entry is the parked op on the line
task automatic name_waiter(line_addr_t line);
  int start;
  start = cycle_count;
  while (!dut.u_park.keep_replay_valid && cycle_count - start < 100) step();
  if (!dut.u_park.keep_replay_valid) begin
    fail($sformatf("no keep candidate for the parked op on line %h", line));
    return;
  end
  if (dut.u_park.u_replay.line_q[dut.u_park.keep_replay_entry] != line) begin
    fail($sformatf(
         "keep candidate holds line %h, the parked op waits on %h",
         dut.u_park.u_replay.line_q[dut.u_park.keep_replay_entry],
         line
         ));
  end
  if (parked_key(line) < 0) fail($sformatf("the model has no parked op on line %h", line));
endtask

function automatic void release_one(int index);
  wb_release_now[index] = 1'b1;
endfunction

// A flush step that found no entry gets the next release. Stash writes already in T1-T3
// when it is kept must park, and the flush step marked as its owner takes it.
task automatic test_keep_flush();
  int set;
  int parks_before;
  keep_setup();
  set = 600;
  flush_sel = '{start: 1'b0, toggle: 1'b0, op: FLUSH_CLEAN, sel: SEL_PART, part: 0, base: '0, lines: '0,
                ways: '0};
  run_cycles(2);
  push_flush(set);
  run_cycles(20);
  if (!flush_waiting) fail("the flush step did not wait for a write-back entry");
  parks_before = parks;
  push_stash_stream(12, 100);
  run_cycles(3);
  release_one(0);
  run_cycles(60);
  if (keeps_flush != 1 || keeps_taken != 1)
    fail($sformatf("%0d keeps for the flush, %0d taken", keeps_flush, keeps_taken));
  if (outcome_count[OUT_FLUSH_CLEAN] != 1)
    fail($sformatf("%0d lines cleaned, expected 1", outcome_count[OUT_FLUSH_CLEAN]));
  if (parks - parks_before < 4) fail("too few stash writes reached T4 while the entry was kept");
  keep_mode = 1'b0;
  wb_hold = 1'b0;
  wait_idle();
  flush_sel = '0;
  drain_resources();
endtask

// A read miss with a dirty victim parks for want of an entry. The next release is kept for
// it while a stream of stash writes with dirty victims passes, and it takes it on replay.
task automatic test_keep_replay();
  line_addr_t miss;
  int         parks_before;
  keep_setup();
  miss = make_line(600, 50);
  push(miss, 0, 0, HINT_NORMAL, 0);
  run_cycles(20);
  name_waiter(miss);
  parks_before = parks;
  push_stash_stream(12, 200);
  run_cycles(3);
  release_one(1);
  run_cycles(80);
  if (keeps_replay != 1 || keeps_taken != 1)
    fail($sformatf("%0d keeps for the parked miss, %0d taken", keeps_replay, keeps_taken));
  if (hit_way(miss) < 0) fail("the parked miss did not allocate");
  if (parks - parks_before < 4) fail("too few stash writes reached T4 while the entry was kept");
  keep_mode = 1'b0;
  wb_hold = 1'b0;
  wait_idle();
  drain_resources();
endtask

// A waiting flush step and a parked miss take turns. With both waiting, the first release
// goes to the flush and, with the flush waiting again, the next to the miss, under the stash
// stream.
task automatic test_keep_alternate();
  line_addr_t miss;
  keep_setup();
  flush_sel = '{
    start: 1'b0,
    toggle: 1'b0,
    op: FLUSH_CLEAN,
    sel: SEL_PART,
    part: 0,
    base: '0,
    lines: '0,
    ways: '0
  };
  run_cycles(2);
  miss = make_line(604, 60);
  push(miss, 0, 0, HINT_NORMAL, 0);
  run_cycles(20);
  name_waiter(miss);
  push_flush(603);
  run_cycles(20);
  if (!flush_waiting) fail("the flush step did not wait for a write-back entry");
  keep_last_flush = 1'b0;
  push_stash_stream(12, 300);
  run_cycles(3);
  release_one(0);
  run_cycles(60);
  if (keeps_flush != 1 || keeps_replay != 0) fail("the first release did not go to the flush");
  push_flush(603);
  run_cycles(20);
  if (!flush_waiting) fail("the second flush step did not wait for a write-back entry");
  push_stash_stream(12, 400);
  run_cycles(3);
  release_one(1);
  run_cycles(80);
  if (keeps_replay != 1 || keeps_flush != 1)
    fail("the second release did not go to the parked miss");
  if (keeps_taken != 2) fail($sformatf("%0d kept entries taken, expected 2", keeps_taken));
  if (hit_way(miss) < 0) fail("the parked miss did not allocate");
  keep_mode = 1'b0;
  wb_hold = 1'b0;
  wait_idle();
  flush_sel = '0;
  drain_resources();
endtask

// RESOURCE TRACKING TESTS
// One free MSHR: read misses on different sets reach T4 in consecutive cycles, so the second
// finds the entry taken by the first and parks, and a released entry is taken in the cycle
// after its release.
task automatic test_alloc_mshr();
  gap_percent = 0;
  stall_percent = 0;
  error_percent = 0;
  fill_min = 2;
  fill_max = 6;
  retire_min = 1;
  retire_max = 2;
  mshr_limit = 1;
  for (int count = 0; count < 400; count++) begin
    push(make_line(100 + count % 64, 200 + count), 0, 0, HINT_NORMAL, 0);
    if (pending.size() > 8) wait_idle_some(8);
  end
  wait_idle();
  drain_resources();
  if (mshr_pair_parks == 0) fail("no miss parked right behind the commit that took the last MSHR");
  if (mshr_reuses == 0) fail("no MSHR was taken in the cycle after its release");
endtask

// One spare write-back entry: write-arounds on different sets reach T4 in consecutive cycles.
task automatic test_alloc_wb();
  gap_percent = 0;
  stall_percent = 0;
  wb_full_min = 1;
  wb_full_max = 2;
  wb_free_min = 1;
  wb_free_max = 4;
  wb_limit = 1;
  for (int count = 0; count < 400; count++) begin
    push(make_line(100 + count % 64, 300 + count), 1, 0, HINT_NOALLOC, 0);
    if (pending.size() > 8) wait_idle_some(8);
  end
  wait_idle();
  drain_resources();
  if (wb_pair_parks == 0) fail("no write parked right behind the commit that took the last entry");
  if (keeps_taken == 0) fail("no release was kept for a parked write and taken by it");
endtask

// Releases race the read merges and forwards that extend the life of their entries. The
// entry must stay out of the free vectors until its next release.
task automatic test_release_race();
  line_addr_t lines[$];
  lines_in_set(lines, 77, 24);
  split_masks();
  mshr_limit = 4;
  wb_limit = 3;
  race_percent = 50;
  for (int count = 0; count < 3000; count++) begin
    push_random(lines, 4);
    if (pending.size() > 8) wait_idle_some(8);
  end
  wait_idle();
  drain_resources();
  if (mshr_races == 0) fail("no MSHR release raced a read merge into it");
  if (wb_races == 0) fail("no write-back release raced a forward from it");
endtask

task automatic run_test();
  case (test_name)
    "random_set":  test_random_set();
    "random_sets": test_random_sets();
    "o1":          test_o1();
    "o2":          test_o2();
    "o3":          test_o3();
    "l2":          test_l2();
    "l8":          test_l8();
    "excl":        test_excl();
    "ecc":         test_ecc();
    "ecc_multi":   test_ecc_multi();
    "ecc_shared":  test_ecc_shared();
    "bandwidth":   test_bandwidth();
    "held_t2":     test_held_t2();
    "ord_o1":      test_ord_o1();
    "ord_o2":      test_ord_o2();
    "ord_o3":      test_ord_o3();
    "ord_l2":      test_ord_l2();
    "targets_full": test_targets_full();
    "decay_victim": test_decay_victim();
    "decay_off":    test_decay_off();
    "decay_alias":  test_decay_alias();
    "decay_stale_hit": test_decay_stale_hit();
    "decay_random": test_decay_random();
    "walk_scrub":   test_walk_scrub();
    "walk_priority": test_walk_priority();
    "walk_last":    test_walk_last();
    "walk_restamp_behind": test_walk_restamp_behind();
    "walk_error_behind": test_walk_error_behind();
    "init":         test_init();
    "flush_clean":  test_flush_clean();
    "flush_inv":    test_flush_inv();
    "flush_clean_inv": test_flush_clean_inv();
    "flush_range":  test_flush_range();
    "flush_nowb":   test_flush_nowb();
    "rcw":          test_rcw();
    "launch":       test_launch();
    "keep_flush":   test_keep_flush();
    "keep_replay":  test_keep_replay();
    "keep_alternate": test_keep_alternate();
    "alloc_mshr":   test_alloc_mshr();
    "alloc_wb":     test_alloc_wb();
    "release_race": test_release_race();
    default:       fail($sformatf("unknown test %s", test_name));
  endcase
endtask
