// Test bodies of the tag pipeline testbench, selected by +test=<name>.

function automatic void masks_all(ref bit [15:0] masks [PARTS], input bit [15:0] value);
  foreach (masks[part]) masks[part] = value;
endfunction

function automatic void lines_in_set(ref line_addr_t lines [$], input int set, input int count,
                                     input int first_tag = 1);
  for (int tag = first_tag; tag < first_tag + count; tag++) lines.push_back(make_line(set, tag));
endfunction

task automatic run_cycles(int count);
  repeat (count) step();
endtask

// Partitions 0-2 own disjoint ways, partition 3 has an empty mask.
task automatic split_masks();
  bit [15:0] masks [PARTS];
  masks_all(masks, 16'hFFFF);
  masks[0] = 16'h00FF;
  masks[1] = 16'h0F00;
  masks[2] = 16'hF000;
  masks[3] = 16'h0000;
  set_masks(masks);
endtask

task automatic test_random_set();
  line_addr_t lines [$];
  lines_in_set(lines, 77, 24);
  split_masks();
  mshr_limit = 4;
  wb_limit = 3;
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
  free_lag = 1'b1;
  stall_percent = 20;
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
  mshr_limit = 1;
  mshr_hold = 1'b1;
  for (int index = 0; index < 40; index++) push(make_line(100 + index % 10, 20 + index), 0, 0, HINT_NORMAL, 0);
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
    push(lines[$urandom % lines.size()], $urandom % 2, $urandom % 2, HINT_NORMAL, 0);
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
  line_addr_t lines [$];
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
  dut.u_tag_ram.memory_q[set][way * TAG_ENTRY_W + bit_index] =
    !dut.u_tag_ram.memory_q[set][way * TAG_ENTRY_W + bit_index];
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
  for (int count = 0; count < 2000; count++) push(lines[count % 64], 0, 0, HINT_NORMAL, 0);
  start = cycle_count;
  hits_before = outcome_count[OUT_RD_HIT];
  wait_idle();
  rate = real'(outcome_count[OUT_RD_HIT] - hits_before) / real'(cycle_count - start);
  $display("read hits per cycle: %0.3f", rate);
  if (rate < 0.25) fail("read-hit rate below 0.25 line ops per cycle");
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
  if (pending.size() != 1) fail("the read of C was issued with no replay entry left");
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
      fail($sformatf("%0d parks before the MSHR freed, expected 1", outcome_count[OUT_PARK] - parks));
    end
    fill_min = 4;
    fill_max = 40;
    wait_idle();
    drain_resources();
  end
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
    "bandwidth":   test_bandwidth();
    "ord_o1":      test_ord_o1();
    "ord_o2":      test_ord_o2();
    "ord_o3":      test_ord_o3();
    "ord_l2":      test_ord_l2();
    "targets_full": test_targets_full();
    default:       fail($sformatf("unknown test %s", test_name));
  endcase
endtask
