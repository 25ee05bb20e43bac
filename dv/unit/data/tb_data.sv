// Random commit streams through slc_data, checked against a word-level model of the array.
module tb_data;
  import slc_pkg::*;
  import slc_data_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam int unsigned NumPorts = 2;
`else
  localparam int unsigned NumPorts = 4;
`endif
  localparam int unsigned WdbLines = NumPorts * WR_CREDITS;
  localparam int unsigned UsedSets = 8;
  localparam int unsigned UsedWays = 4;
  localparam int unsigned WatchdogCycles = 400_000;
  localparam int unsigned Rows = 8192;
  // Cycles from a commit to its first hit beat at the response queue, unloaded
  localparam int unsigned IssuedDelay = 5;
  localparam int unsigned LaunchedDelay = 3;
  localparam int unsigned RspCredits = 7;  // response queue entries per port for hit beats
  localparam int unsigned MergeSlots = 2;
  localparam int unsigned RcwHoldMax = 7;  // cycles a rewrite may be held for reads to launch
  // Hit reads for different ports may pass each other, so events are matched in a small window.
  localparam int unsigned Window = 4;

  typedef enum int {
    W_CLEAN,
    W_CE,
    W_UE,
    W_POISON
  } word_state_e;

  typedef struct {
    logic [WB_W-1:0] wb;
    logic            beat;
    beat_t           data;
  } wb_beat_exp_t;

  typedef struct {
    logic [MSHR_W-1:0] mshr;
    logic              beat;
    beat_t             data;
  } merge_exp_t;

  typedef struct {
    logic [WDB_W-1:0]  slot;
    logic [PORT_W-1:0] port;
  } release_exp_t;

  typedef struct {
    err_kind_e        kind;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    line_addr_t       line;
  } err_exp_t;

  // First beat of a hit read: whether the launch returns it, and when it was committed
  class read_timing;
    bit          kept;
    int unsigned commit_cycle;
  endclass

  typedef enum int {
    LAUNCH_NONE,
    LAUNCH_MATCH,      // launch and the commit of that read hit
    LAUNCH_HOLD,       // T4 holds the op for a cycle or more before its commit
    LAUNCH_OTHER_WAY,  // T3 hit way corrected at T4
    LAUNCH_OTHER_BEAT  // launch of a beat that is not the op's first
  } launch_mode_e;

  // DUT SIGNALS
  logic                  clk;
  logic                  rst_n;
  commit_t               commit;
  data_launch_t          launch;
  logic                  read_ahead;
  logic                  data_ready;
  logic                  wdb_we;
  logic [WDB_W-1:0]      wdb_slot;
  logic                  wdb_beat;
  beat_t                 wdb_data;
  logic                  release_valid;
  logic [WDB_W-1:0]      release_slot;
  logic [PORT_W-1:0]     release_port;
  logic [NumPorts-1:0]   rsp_credit;
  logic                  rsp_hold;
  logic                  rsp_valid;
  rd_rsp_t               rsp;
  logic                  merge_valid;
  logic                  merge_ready;
  logic [MSHR_W-1:0]     merge_mshr;
  logic                  merge_beat;
  beat_t                 merge_data;
  logic                  inst_rd_valid;
  logic                  inst_rd_ready;
  logic [MSHR_W-1:0]     inst_rd_mshr;
  logic                  inst_rd_beat;
  logic                  inst_data_valid;
  beat_t                 inst_data;
  logic                  wr_valid;
  logic                  wr_ready;
  logic [WB_W-1:0]       wr_wb;
  logic                  wr_beat;
  beat_t                 wr_data;
  logic                  rcw_valid;
  logic                  rcw_ready;
  rcw_req_t              rcw;
  err_evt_t              err_evt;
  logic                  idle;

  slc_data #(
    .NUM_PORTS (NumPorts),
    .WDB_LINES (WdbLines)
  ) dut (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .commit_i             (commit),
    .launch_i             (launch),
    .read_ahead_i         (read_ahead),
    .data_ready_o         (data_ready),
    .wdb_we_i             (wdb_we),
    .wdb_slot_i           (wdb_slot),
    .wdb_beat_i           (wdb_beat),
    .wdb_i                (wdb_data),
    .release_valid_o      (release_valid),
    .release_slot_o       (release_slot),
    .release_port_o       (release_port),
    .rsp_credit_i         (rsp_credit),
    .rsp_hold_i           (rsp_hold),
    .rsp_valid_o          (rsp_valid),
    .rsp_o                (rsp),
    .merge_valid_o        (merge_valid),
    .merge_ready_i        (merge_ready),
    .merge_mshr_o         (merge_mshr),
    .merge_beat_o         (merge_beat),
    .merge_o              (merge_data),
    .inst_rd_valid_o      (inst_rd_valid),
    .inst_rd_ready_i      (inst_rd_ready),
    .inst_rd_mshr_o       (inst_rd_mshr),
    .inst_rd_beat_o       (inst_rd_beat),
    .inst_rd_data_valid_i (inst_data_valid),
    .inst_rd_data_i       (inst_data),
    .wr_valid_o           (wr_valid),
    .wr_ready_i           (wr_ready),
    .wr_wb_o              (wr_wb),
    .wr_beat_o            (wr_beat),
    .wr_o                 (wr_data),
    .rcw_valid_o          (rcw_valid),
    .rcw_ready_i          (rcw_ready),
    .rcw_o                (rcw),
    .err_evt_o            (err_evt),
    .idle_o               (idle)
  );

  // MODEL STATE
  logic [BEAT_W-1:0] model_data  [UsedSets][UsedWays][BEATS];
  word_state_e       model_state [UsedSets][UsedWays][BEATS][WORDS_PER_BEAT];
  beat_t             mshr_line   [MSHRS][BEATS];
  rd_rsp_t           exp_rsp     [NumPorts][$];
  read_timing        exp_timing  [NumPorts][$];  // null for a beat that is not the first
  wb_beat_exp_t      exp_wb      [$];
  merge_exp_t        exp_merge   [$];
  release_exp_t      exp_release [$];
  err_exp_t          exp_err     [$];
  rcw_req_t          exp_rcw     [$];
  rcw_req_t          rcw_todo    [$];
  logic [WDB_W-1:0]  free_slots  [$];

  int unsigned errors;
  int unsigned cycles;
  int unsigned bank_reads;
  int unsigned reserved [NumPorts];   // hit beats reserved and not yet returned
  int unsigned credits [NumPorts];    // credits held by the data unit, as the queues see them
  int unsigned credits_owed [NumPorts];  // entries not yet handed back
  int unsigned credit_due [NumPorts][$];  // cycles at which freed entries go back
  bit          tag_bit;            // mask a launch behind a commit with data work, as T4 does
  int unsigned dropped_data_op;    // launches dropped behind a commit with data work
  int unsigned merge_full_seen;    // cycles with every merge landing entry taken
  int unsigned merge_wait_seen;    // cycles with a landed merge beat not taken
  int unsigned hold_seen;          // free slot requests that met a hit read at S0
  int unsigned passes;
  int unsigned exp_bank_reads;
  int unsigned inst_latency;
  int unsigned op_count;
  int unsigned inject_count;
  int unsigned scrub_count;
  int unsigned install_count;
  int unsigned busy_percent;
  int unsigned launch_percent;
  int unsigned ahead_percent;      // cycles with read_ahead high at random
  int unsigned drive_count;        // driver cycles, for the read_ahead windows
  int unsigned ahead_from [$];     // read_ahead high in driver cycles from..to
  int unsigned ahead_to [$];
  int unsigned stall_percent;      // merges not taken by the MSHRs
  int          relaunch;           // launch again while T4 holds: -1 random
  bit          force_partial;      // write hits as read-modify-writes
  int unsigned block_room_cycle;   // a free slot request in this cycle
  int unsigned hold_until;         // free slot requests up to this cycle
  int unsigned credit_freeze_until;  // no entry goes back up to this cycle
  int unsigned launches_taken;
  int unsigned launches_kept;
  int unsigned launches_dropped;
  bit          launch_taken_prev;
  data_launch_t launch_prev;
  bit          stop_random;
  int unsigned first_rsp_cycle;
  int unsigned commit_cycle;

  // install data pipe
  beat_t       inst_pipe_data  [8];
  logic        inst_pipe_valid [8];

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycles, what);
  endfunction

  // CLOCK, RESET, WATCHDOG
  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // BANK ACCESS FOR INJECTION
  // Each bank is four RAMs of 2048 rows, selected by row[12:11].
  function automatic logic [287:0] bank_row(int bank, int row);
    case (bank * 4 + (row >> 11))
      0: return dut.u_array.g_bank[0].u_group.g_part[0].u_ram.memory_q[row & 2047];
      1: return dut.u_array.g_bank[0].u_group.g_part[1].u_ram.memory_q[row & 2047];
      2: return dut.u_array.g_bank[0].u_group.g_part[2].u_ram.memory_q[row & 2047];
      3: return dut.u_array.g_bank[0].u_group.g_part[3].u_ram.memory_q[row & 2047];
      4: return dut.u_array.g_bank[1].u_group.g_part[0].u_ram.memory_q[row & 2047];
      5: return dut.u_array.g_bank[1].u_group.g_part[1].u_ram.memory_q[row & 2047];
      6: return dut.u_array.g_bank[1].u_group.g_part[2].u_ram.memory_q[row & 2047];
      7: return dut.u_array.g_bank[1].u_group.g_part[3].u_ram.memory_q[row & 2047];
      8: return dut.u_array.g_bank[2].u_group.g_part[0].u_ram.memory_q[row & 2047];
      9: return dut.u_array.g_bank[2].u_group.g_part[1].u_ram.memory_q[row & 2047];
      10: return dut.u_array.g_bank[2].u_group.g_part[2].u_ram.memory_q[row & 2047];
      11: return dut.u_array.g_bank[2].u_group.g_part[3].u_ram.memory_q[row & 2047];
      12: return dut.u_array.g_bank[3].u_group.g_part[0].u_ram.memory_q[row & 2047];
      13: return dut.u_array.g_bank[3].u_group.g_part[1].u_ram.memory_q[row & 2047];
      14: return dut.u_array.g_bank[3].u_group.g_part[2].u_ram.memory_q[row & 2047];
      default: return dut.u_array.g_bank[3].u_group.g_part[3].u_ram.memory_q[row & 2047];
    endcase
  endfunction

  task automatic set_bank_row(int bank, int row, logic [287:0] value);
    case (bank * 4 + (row >> 11))
      0: dut.u_array.g_bank[0].u_group.g_part[0].u_ram.memory_q[row & 2047] = value;
      1: dut.u_array.g_bank[0].u_group.g_part[1].u_ram.memory_q[row & 2047] = value;
      2: dut.u_array.g_bank[0].u_group.g_part[2].u_ram.memory_q[row & 2047] = value;
      3: dut.u_array.g_bank[0].u_group.g_part[3].u_ram.memory_q[row & 2047] = value;
      4: dut.u_array.g_bank[1].u_group.g_part[0].u_ram.memory_q[row & 2047] = value;
      5: dut.u_array.g_bank[1].u_group.g_part[1].u_ram.memory_q[row & 2047] = value;
      6: dut.u_array.g_bank[1].u_group.g_part[2].u_ram.memory_q[row & 2047] = value;
      7: dut.u_array.g_bank[1].u_group.g_part[3].u_ram.memory_q[row & 2047] = value;
      8: dut.u_array.g_bank[2].u_group.g_part[0].u_ram.memory_q[row & 2047] = value;
      9: dut.u_array.g_bank[2].u_group.g_part[1].u_ram.memory_q[row & 2047] = value;
      10: dut.u_array.g_bank[2].u_group.g_part[2].u_ram.memory_q[row & 2047] = value;
      11: dut.u_array.g_bank[2].u_group.g_part[3].u_ram.memory_q[row & 2047] = value;
      12: dut.u_array.g_bank[3].u_group.g_part[0].u_ram.memory_q[row & 2047] = value;
      13: dut.u_array.g_bank[3].u_group.g_part[1].u_ram.memory_q[row & 2047] = value;
      14: dut.u_array.g_bank[3].u_group.g_part[2].u_ram.memory_q[row & 2047] = value;
      default: dut.u_array.g_bank[3].u_group.g_part[3].u_ram.memory_q[row & 2047] = value;
    endcase
  endtask

  function automatic int row_of(int set, int way, int beat);
    return ((set >> 2) << 5) | (way << 1) | beat;
  endfunction

  // Flip one or two bits of a word. A double flip may include check bits.
  task automatic inject(int set, int way, int beat, int word, int flips);
    logic [287:0] value;
    int first;
    int second;
    value  = bank_row(set % 4, row_of(set, way, beat));
    first  = $urandom_range(0, 71);
    second = (first + $urandom_range(1, 71)) % 72;
    value[word*72+first] = !value[word*72+first];
    if (flips == 2) value[word*72+second] = !value[word*72+second];
    set_bank_row(set % 4, row_of(set, way, beat), value);
    if (model_state[set][way][beat][word] == W_POISON) begin
      model_state[set][way][beat][word] = W_UE;
    end else begin
      model_state[set][way][beat][word] = (flips == 1) ? W_CE : W_UE;
    end
  endtask

  // MODEL OPERATIONS
  function automatic line_addr_t line_of_op(int set);
    line_addr_t line;
    line = {$urandom, $urandom};
    line[SET_W-1:0] = SET_W'(set);
    return line;
  endfunction

  // A bank read as seen by the model: expected poison, events and corrected data.
  function automatic logic [3:0] read_beat(int set, int way, int beat, bit rewrite,
                                           line_addr_t line, output bit any_ce);
    logic [3:0] poison;
    bit any_ue;
    any_ce = 0;
    any_ue = 0;
    poison = '0;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      case (model_state[set][way][beat][word])
        W_CE: any_ce = 1;
        W_UE: begin
          any_ue       = 1;
          poison[word] = 1'b1;
        end
        W_POISON: poison[word] = 1'b1;
        default: ;
      endcase
    end
    exp_bank_reads++;
    if (any_ue) begin
      exp_err.push_back('{ERR_DATA_UE, SET_W'(set), WAY_W'(way), line});
    end else if (any_ce && !rewrite) begin
      exp_err.push_back('{ERR_DATA_CE, SET_W'(set), WAY_W'(way), line});
    end
    return poison;
  endfunction

  // After a beat is rewritten: corrected words are clean, unreadable ones are poison.
  function automatic void settle_beat(int set, int way, int beat);
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      if (model_state[set][way][beat][word] == W_CE) model_state[set][way][beat][word] = W_CLEAN;
      if (model_state[set][way][beat][word] == W_UE) model_state[set][way][beat][word] = W_POISON;
    end
  endfunction

  function automatic void victim_reads(int set, int way, logic [WB_W-1:0] wb, line_addr_t line);
    bit any_ce;
    for (int beat = 0; beat < BEATS; beat++) begin
      wb_beat_exp_t entry;
      entry.wb          = wb;
      entry.beat        = beat[0];
      entry.data.poison = read_beat(set, way, beat, 0, line, any_ce);
      entry.data.data   = model_data[set][way][beat];
      entry.data.strb   = '1;
      exp_wb.push_back(entry);
    end
  endfunction

  function automatic beat_t random_beat(bit full, bit allow_poison);
    beat_t beat;
    int shape;
    beat.data   = {8{$urandom}};
    beat.poison = '0;
    shape       = full ? 0 : $urandom_range(1, 3);
    case (shape)
      0: beat.strb = '1;
      1: beat.strb = $urandom;
      2: beat.strb = 32'hFF << (8 * $urandom_range(0, 3)) | (32'h1 << $urandom_range(0, 31));
      default: beat.strb = 32'h1 << $urandom_range(0, 31);
    endcase
    if (beat.strb == '0) beat.strb = 32'h1;
    if (allow_poison && $urandom_range(0, 9) == 0) beat.poison[$urandom_range(0, 3)] = 1'b1;
    return beat;
  endfunction

  // Write data through the array model, word by word.
  function automatic void array_write(int set, int way, int beat, beat_t wdata, bit read_first);
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      logic [7:0] strobes;
      strobes = wdata.strb[word*8+:8];
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        if (strobes[byte_index]) begin
          model_data[set][way][beat][word*64+byte_index*8+:8] = wdata.data[word*64+byte_index*8+:8];
        end
      end
      if (&strobes) begin
        model_state[set][way][beat][word] = wdata.poison[word] ? W_POISON : W_CLEAN;
      end else if (|strobes) begin
        if (wdata.poison[word] || model_state[set][way][beat][word] inside {W_UE, W_POISON}) begin
          model_state[set][way][beat][word] = W_POISON;
        end else begin
          model_state[set][way][beat][word] = W_CLEAN;
        end
      end
    end
    if (read_first) settle_beat(set, way, beat);
  endfunction

  // DRIVER
  // The driver stands in for T4 of the tag pipeline. An op waits in T4 until the data
  // unit is ready, its launch (if any) is presented in its T4 cycles, and its commit
  // record follows in the cycle after T4 lets it go, together with the next op's T4.
  data_launch_t t4_launch;       // launch of the next op sent
  int unsigned  t4_hold;         // cycles that op stays in T4 although the data unit is ready
  int unsigned  last_t4_hold;
  bit           t4_relaunch;     // the launch is presented again in those cycles
  commit_t      pending_commit;
  bit           pending_valid;
  read_timing   pending_timing;
  read_timing   presented_timing;

  task automatic wait_cycle();
    @(negedge clk);
    drive_count++;
    read_ahead = ($urandom_range(0, 99) < ahead_percent);
    foreach (ahead_from[index]) begin
      if (drive_count >= ahead_from[index] && drive_count <= ahead_to[index]) read_ahead = 1'b1;
    end
    while (ahead_to.size() != 0 && ahead_to[0] < drive_count) begin
      void'(ahead_from.pop_front());
      void'(ahead_to.pop_front());
    end
    commit           = pending_valid ? pending_commit : '0;
    launch           = '0;
    presented_timing = pending_valid ? pending_timing : null;
    if (pending_valid) begin
      commit_cycle = cycles;
      if ($test$plusargs("trace")) begin
        $display("%0d commit %s set %0d way %0d mask %b crit %0d port %0d victim %0d slot %0d",
                 cycles, pending_commit.outcome.name(), pending_commit.set, pending_commit.way,
                 pending_commit.beat_mask, pending_commit.crit_beat, pending_commit.port,
                 pending_commit.victim, pending_commit.wdb_slot);
      end
    end
    pending_valid = 1'b0;
  endtask

  task automatic send_commit(commit_t value, read_timing timing = null);
    int unsigned held;
    held = 0;
    wait_cycle();
    launch = t4_offer(t4_launch);
    while (!data_ready || held < t4_hold) begin
      held++;
      wait_cycle();
      if (t4_relaunch) launch = t4_offer(t4_launch);
    end
    pending_commit = value;
    pending_timing = timing;
    pending_valid  = 1'b1;
    last_t4_hold   = t4_hold;
    t4_launch      = '0;
    t4_hold        = 0;
    t4_relaunch    = 1'b0;
    op_count++;
  endtask

  // With the tag pipeline's registered bit, T4 offers no launch in the cycle after it sent
  // a commit with data work.
  function automatic data_launch_t t4_offer(data_launch_t value);
    data_launch_t offered;
    offered = value;
    if (tag_bit && data_work(commit)) offered.valid = 1'b0;
    return offered;
  endfunction

  task automatic idle_cycles(int count);
    repeat (count) wait_cycle();
  endtask

  // A read whose T4 is the given number of driver cycles ahead, as the tag pipeline shows
  // it: read_ahead is high in the three cycles before that T4.
  function automatic void read_coming(int unsigned t4_in);
    ahead_from.push_back(drive_count + t4_in - 3);
    ahead_to.push_back(drive_count + t4_in - 1);
  endfunction

  task automatic take_slot(output logic [WDB_W-1:0] slot);
    while (free_slots.size() == 0) begin
      wait_cycle();
      wdb_we = 1'b0;
    end
    slot = free_slots.pop_front();
  endtask

  task automatic fill_wdb(logic [WDB_W-1:0] slot, logic [BEATS-1:0] mask, beat_t line_data[BEATS]);
    for (int beat = 0; beat < BEATS; beat++) begin
      if (mask[beat]) begin
        wait_cycle();
        wdb_we   = 1'b1;
        wdb_slot = slot;
        wdb_beat = beat[0];
        wdb_data = line_data[beat];
        wait_cycle();
        wdb_we = 1'b0;
      end
    end
  endtask

  function automatic commit_t base_commit(outcome_e outcome, int set, int way);
    commit_t value;
    value           = '0;
    value.valid     = 1'b1;
    value.outcome   = outcome;
    value.op        = OP_READ;
    value.set       = SET_W'(set);
    value.way       = WAY_W'(way);
    value.line      = line_of_op(set);
    value.port      = PORT_W'($urandom_range(0, NumPorts - 1));
    value.rb_slot   = RB_SLOT_W'($urandom);
    value.wr_slot   = WR_SLOT_W'($urandom);
    value.mshr      = MSHR_W'($urandom_range(0, MSHRS - 1));
    value.wb        = WB_W'($urandom);
    value.crit_beat = 1'($urandom);
    value.beat_mask = BEATS'($urandom_range(1, 3));
    return value;
  endfunction

  task automatic do_install(int set, int way, bit allow_poison, logic [3:0] forced_poison = '0);
    commit_t value;
    value = base_commit(OUT_INSTALL, set, way);
    value.op = OP_INSTALL;
    // rotate through the entries so a line buffer is never reused while it is read
    value.mshr = MSHR_W'(install_count % MSHRS);
    install_count++;
    for (int beat = 0; beat < BEATS; beat++) begin
      mshr_line[value.mshr][beat] = random_beat(1, allow_poison);
      mshr_line[value.mshr][beat].poison |= forced_poison;
    end
    for (int beat = 0; beat < BEATS; beat++) begin
      model_data[set][way][beat] = mshr_line[value.mshr][beat].data;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        model_state[set][way][beat][word] = mshr_line[value.mshr][beat].poison[word] ? W_POISON : W_CLEAN;
      end
    end
    send_commit(value);
  endtask

  // The launch of a read hit, presented by send_commit in the op's T4 cycles
  function automatic void set_launch(commit_t value, launch_mode_e mode);
    logic first;
    if (mode == LAUNCH_NONE) return;
    first       = (value.beat_mask == 2'b11) ? value.crit_beat : value.beat_mask[1];
    t4_relaunch = 1'b1;
    t4_launch.valid = 1'b1;
    t4_launch.set   = value.set;
    t4_launch.way   = value.way;
    t4_launch.beat  = value.crit_beat;
    case (mode)
      LAUNCH_HOLD: begin
        t4_hold     = $urandom_range(1, 3);
        t4_relaunch = (relaunch < 0) ? 1'($urandom) : 1'(relaunch);
      end
      LAUNCH_OTHER_WAY: t4_launch.way = WAY_W'((int'(value.way) + $urandom_range(1, UsedWays - 1)) % UsedWays);
      LAUNCH_OTHER_BEAT: t4_launch.beat = !first;
      default: ;
    endcase
  endfunction

  function automatic launch_mode_e pick_launch();
    int choice;
    if ($urandom_range(0, 99) >= launch_percent) return LAUNCH_NONE;
    choice = $urandom_range(0, 9);
    if (choice < 7) return LAUNCH_MATCH;
    if (choice < 8) return LAUNCH_HOLD;
    if (choice < 9) return LAUNCH_OTHER_WAY;
    return LAUNCH_OTHER_BEAT;
  endfunction

  // beats: 0 any mask, 1 one beat, 2 both beats. A launched read of one beat asks for its
  // critical beat, as the port would.
  task automatic do_read(int set, int way, launch_mode_e mode = LAUNCH_NONE, int beats = 0,
                         int crit = -1, int port = -1);
    commit_t value;
    int order [$];
    read_timing timing;
    value = base_commit(OUT_RD_HIT, set, way);
    value.excl = ($urandom_range(0, 7) == 0);
    if (beats == 1) value.beat_mask = 2'b01 << value.crit_beat;
    if (beats == 2) value.beat_mask = 2'b11;
    if (crit >= 0) value.crit_beat = crit[0];
    if (port >= 0) value.port = PORT_W'(port);
    if (mode != LAUNCH_NONE && value.beat_mask != 2'b11) value.beat_mask = 2'b01 << value.crit_beat;
    if (value.beat_mask == 2'b11) begin
      order = '{int'(value.crit_beat), int'(!value.crit_beat)};
    end else begin
      order = '{int'(value.beat_mask[1])};
    end
    timing = new();
    foreach (order[index]) begin
      rd_rsp_t entry;
      bit any_ce;
      entry.port   = value.port;
      entry.slot   = value.rb_slot;
      entry.beat   = order[index][0];
      entry.last   = (index == order.size() - 1);
      entry.poison = read_beat(set, way, order[index], 0, value.line, any_ce);
      entry.data   = model_data[set][way][order[index]];
      entry.resp   = (entry.poison != '0) ? RESP_SLVERR : (value.excl ? RESP_EXOKAY : RESP_OKAY);
      exp_rsp[value.port].push_back(entry);
      exp_timing[value.port].push_back((index == 0) ? timing : null);
      if (any_ce) exp_rcw.push_back('{SET_W'(set), WAY_W'(way), value.line});
    end
    set_launch(value, mode);
    send_commit(value, timing);
  endtask

  task automatic do_write(outcome_e outcome, int set, int way);
    commit_t value;
    beat_t line_data [BEATS];
    logic [WDB_W-1:0] slot;
    bit full;
    bit any_ce;
    value = base_commit(outcome, set, way);
    value.op = OP_WRITE;
    full = (outcome == OUT_WR_MISS_FULL) || (!force_partial && $urandom_range(0, 3) == 0);
    if (outcome == OUT_WR_MISS_FULL) value.beat_mask = 2'b11;
    for (int beat = 0; beat < BEATS; beat++) line_data[beat] = random_beat(full, 1);
    take_slot(slot);
    value.wdb_slot = slot;
    fill_wdb(slot, value.beat_mask, line_data);

    if (outcome inside {OUT_WR_MISS_FULL, OUT_WR_MISS_PARTIAL}) begin
      value.victim      = ($urandom_range(0, 1) == 0);
      value.victim_line = line_of_op(set);
      if (value.victim) victim_reads(set, way, value.wb, value.victim_line);
    end

    for (int beat = 0; beat < BEATS; beat++) begin
      if (value.beat_mask[beat]) begin
        case (outcome)
          OUT_WR_HIT, OUT_WR_MISS_FULL: begin
            if (line_data[beat].strb != '1) begin
              void'(read_beat(set, way, beat, 0, value.line, any_ce));
              array_write(set, way, beat, line_data[beat], 1);
            end else begin
              array_write(set, way, beat, line_data[beat], 0);
            end
          end
          OUT_WR_MERGE, OUT_WR_MISS_PARTIAL: exp_merge.push_back('{value.mshr, beat[0], line_data[beat]});
          default: ;
        endcase
      end
      if (outcome == OUT_WR_AROUND) begin
        exp_wb.push_back('{value.wb, beat[0], value.beat_mask[beat] ? line_data[beat] : '0});
      end
    end
    exp_release.push_back('{slot, value.port});
    send_commit(value);
  endtask

  task automatic do_excl_fail();
    commit_t value;
    beat_t line_data [BEATS];
    logic [WDB_W-1:0] slot;
    value = base_commit(OUT_EXCL_FAIL, $urandom_range(0, UsedSets - 1), 0);
    value.op = OP_WRITE;
    for (int beat = 0; beat < BEATS; beat++) line_data[beat] = random_beat(0, 0);
    take_slot(slot);
    value.wdb_slot = slot;
    fill_wdb(slot, value.beat_mask, line_data);
    exp_release.push_back('{slot, value.port});
    send_commit(value);
  endtask

  task automatic do_victim_only(outcome_e outcome, int set, int way);
    commit_t value;
    value             = base_commit(outcome, set, way);
    value.victim      = 1'b1;
    value.victim_line = line_of_op(set);
    victim_reads(set, way, value.wb, value.victim_line);
    send_commit(value);
  endtask

  task automatic do_rcw(int set, int way, line_addr_t line, int port = -1);
    commit_t value;
    bit any_ce;
    value      = base_commit(OUT_RCW, set, way);
    value.op   = OP_RCW;
    value.line = line;
    if (port >= 0) value.port = PORT_W'(port);
    for (int beat = 0; beat < BEATS; beat++) begin
      void'(read_beat(set, way, beat, 1, line, any_ce));
      if (any_ce) settle_beat(set, way, beat);
    end
    send_commit(value);
  endtask

  // Walker scrub: like a rewrite, but a beat with an uncorrectable word is written back as
  // poison too, and correctable errors are logged.
  task automatic do_scrub(int set, int way, int port = -1);
    commit_t value;
    bit any_ce;
    bit any_ue;
    value       = base_commit(OUT_WALK, set, way);
    value.op    = OP_WALK;
    value.scrub = 1'b1;
    value.line  = line_of_op(set);
    if (port >= 0) value.port = PORT_W'(port);
    for (int beat = 0; beat < BEATS; beat++) begin
      any_ue = 0;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        if (model_state[set][way][beat][word] == W_UE) any_ue = 1;
      end
      void'(read_beat(set, way, beat, 0, value.line, any_ce));
      if (any_ce || any_ue) settle_beat(set, way, beat);
    end
    scrub_count++;
    send_commit(value);
  endtask

  task automatic do_nothing();
    commit_t value;
    outcome_e choices [5] = '{OUT_PARK, OUT_RD_MERGE, OUT_SKIP, OUT_RD_FORWARD, OUT_WALK};
    value = base_commit(choices[$urandom_range(0, 4)], $urandom_range(0, UsedSets - 1), 0);
    if (value.outcome == OUT_WALK) value.op = OP_WALK;
    send_commit(value);
  endtask

  task automatic drain();
    int quiet;
    quiet = 0;
    while (quiet < 12) begin
      wait_cycle();
      if (idle && !release_valid && !rcw_valid && !inst_data_valid) quiet++;
      else quiet = 0;
    end
  endtask

  task automatic random_injection();
    int set;
    int way;
    int beat;
    int word;
    drain();
    set  = $urandom_range(0, UsedSets - 1);
    way  = $urandom_range(0, UsedWays - 1);
    beat = $urandom_range(0, 1);
    word = $urandom_range(0, 3);
    // Poison plus two flips is beyond the code, so a poisoned word takes one flip only.
    if (model_state[set][way][beat][word] == W_POISON) begin
      inject(set, way, beat, word, 1);
      inject_count++;
    end else if (model_state[set][way][beat][word] == W_CLEAN) begin
      inject(set, way, beat, word, $urandom_range(0, 2) == 0 ? 2 : 1);
      inject_count++;
    end
  endtask

  // OUTPUT SIDE
  // The testbench stands in for the response queues: it hands out the hit beat credits
  // after reset, one per port and cycle, and gives an entry back some cycles after its beat.
  int unsigned since_reset;

  always @(negedge clk) begin
    if (!rst_n) begin
      since_reset = 0;
      rsp_credit    <= '0;
      rsp_hold      <= 1'b0;
      merge_ready   <= 1'b1;
      wr_ready      <= 1'b1;
      inst_rd_ready <= 1'b1;
      rcw_ready     <= 1'b1;
      for (int port = 0; port < NumPorts; port++) begin
        credits[port]      = 0;
        credits_owed[port] = RspCredits;
        credit_due[port].delete();
      end
    end else begin
      since_reset++;
      for (int port = 0; port < NumPorts; port++) begin
        bit send;
        send = 0;
        if (since_reset >= 2 && credits_owed[port] != 0) begin
          send = 1;
          credits_owed[port]--;
        end else if (cycles > credit_freeze_until && credit_due[port].size() != 0 &&
                     credit_due[port][0] <= cycles) begin
          send = 1;
          void'(credit_due[port].pop_front());
        end
        rsp_credit[port] <= send;
        if (send) credits[port]++;
      end
      rsp_hold <= ($urandom_range(0, 99) < busy_percent / 4) || (cycles == block_room_cycle) ||
                  (cycles <= hold_until);
      merge_ready   <= ($urandom_range(0, 99) >= stall_percent);
      wr_ready      <= 1'b1;
      inst_rd_ready <= ($urandom_range(0, 99) >= busy_percent);
      rcw_ready     <= 1'b1;
    end

    // install data after a fixed latency
    for (int stage = 7; stage > 0; stage--) begin
      inst_pipe_valid[stage] = inst_pipe_valid[stage-1];
      inst_pipe_data[stage]  = inst_pipe_data[stage-1];
    end
    inst_pipe_valid[0] = 1'b0;
    inst_data_valid    <= inst_pipe_valid[inst_latency];
    inst_data          <= inst_pipe_data[inst_latency];

    #1;
    if (rst_n && since_reset >= 2) check_outputs();
    else begin
      launch_taken_prev = 1'b0;
      flag_prev         = FLAG_RESET;
      commit_work_prev  = 1'b0;
      hold_prev         = 1'b0;
      ahead_prev        = read_ahead;
      rcw_wait          = 0;
      for (int port = 0; port < NumPorts; port++) credits_prev[port] = credits[port];
    end
  end

  // LAUNCH RULE
  // The testbench works out the launch flag of the next cycle from the rule, looking at the
  // queue count, the stage registers and its own credit count, and whether the commit of
  // the cycle after a taken launch keeps it. A choice of the data unit that differs is an
  // error.
  typedef enum int {
    TAKE,
    NO_LAUNCH,
    REFUSE_QUEUE,
    REFUSE_WORK,
    REFUSE_WRITE,
    REFUSE_CREDIT,
    REFUSE_HOLD,
    FLAG_RESET
  } launch_verdict_e;

  int unsigned     verdicts [8];
  launch_verdict_e flag_prev;         // flag registered in the last cycle
  bit              flag_merge_only;   // the flag was refused for a write in M alone
  bit              commit_work_prev;  // the commit of the last cycle had data work
  bit              rewrite_commit_prev;  // that work was a rewrite or scrub
  bit              hold_prev;
  int unsigned     credits_prev [NumPorts];
  int unsigned     refused_merge;     // launches refused on a write in M alone
  int unsigned     held_merge_row;    // S0 reads held on the row of the write in M
  bit              ahead_prev;        // read_ahead of the last cycle, as the data unit holds it
  int unsigned     rcw_wait;          // cycles the oldest op, an unstarted rewrite, has waited
  int unsigned     taken_rcw_queued;  // launches taken with a rewrite held back for them
  int unsigned     taken_rcw_flight;  // launches taken with rewrite beats between F and S1
  int unsigned     kept_past_rcw;     // launches kept ahead of a queued rewrite
  int unsigned     kept_past_rcw_two; // the same, with a second beat to issue
  int unsigned     rcw_starts;
  int unsigned     last_rcw_start;    // cycle of the last first beat of a rewrite at S0
  int unsigned     last_rcw_commit;   // cycle of the last rewrite or scrub commit
  int unsigned     err_events;

  function automatic bit data_work(commit_t value);
    if (!value.valid) return 0;
    case (value.outcome)
      OUT_RD_HIT, OUT_WR_HIT, OUT_WR_MISS_FULL, OUT_WR_MISS_PARTIAL, OUT_WR_MERGE, OUT_WR_AROUND,
      OUT_EXCL_FAIL, OUT_INSTALL, OUT_RCW:
      return 1;
      OUT_RD_MISS, OUT_FLUSH_CLEAN, OUT_FLUSH_INV: return value.victim;
      OUT_WALK: return value.scrub;
      default: return 0;
    endcase
  endfunction

  function automatic bit rewrite_commit(commit_t value);
    return value.valid && ((value.outcome == OUT_RCW) || (value.outcome == OUT_WALK && value.scrub));
  endfunction

  // Beats that write buffer data. Rewrite beats are left out: their writes reach the banks
  // after a launch and change no data a read returns.
  function automatic bit stores(logic valid, stage_t stage);
    return valid && (stage.uop inside {UOP_RMW, UOP_WRITE});
  endfunction

  function automatic bit rewrite_beat(logic valid, stage_t stage);
    return valid && (stage.uop == UOP_RCW);
  endfunction

  // The only queued op is a rewrite that has not issued a beat.
  function automatic bit rewrite_alone();
    return dut.u_seq.opq_count == 1 && dut.u_seq.queued.kind == DOP_RCW && !dut.u_seq.step_q &&
           !dut.u_seq.alt_q;
  endfunction

  // The oldest op is a rewrite that has not issued a beat (a read may be working ahead of it).
  function automatic bit rewrite_waits();
    if (dut.u_seq.opq_count == 0) return rewrite_commit(commit);
    return dut.u_seq.queued.kind == DOP_RCW && (!dut.u_seq.step_q || dut.u_seq.alt_q);
  endfunction

  // A waiting rewrite is held while a read is in T2 to T4, for at most RcwHoldMax cycles,
  // and only while at most one op is queued.
  function automatic bit rewrite_held();
    return ahead_prev && rcw_wait < RcwHoldMax && dut.u_seq.opq_count <= 1;
  endfunction

  function automatic launch_verdict_e flag_rule();
    bit staged_write;
    bit hold_both;
    bit rewrite_only;
    staged_write    = stores(dut.u_seq.f_valid_q, dut.u_seq.f_q) ||
                      stores(dut.u_seq.a_valid_q, dut.u_seq.a_q) ||
                      stores(dut.u_seq.g_valid_q, dut.u_seq.g_q) ||
                      stores(dut.u_seq.d_valid_q, dut.u_seq.d_q) ||
                      stores(dut.u_seq.s1_valid_q, dut.u_seq.s1_q);
    flag_merge_only = !staged_write && dut.m_valid && !inst_data_valid;
    // the hold keeps the rewrite back now and in the launch cycle
    hold_both = ahead_prev && rcw_wait + 1 < RcwHoldMax;
    if (dut.u_seq.opq_count > 1) return REFUSE_QUEUE;
    if (dut.u_seq.opq_count == 1 && !(rewrite_alone() && hold_both)) return REFUSE_QUEUE;
    rewrite_only = (dut.u_seq.opq_count == 0) && rewrite_commit(commit) && hold_both;
    if (data_work(commit) && !rewrite_only) return REFUSE_WORK;
    if (staged_write || dut.m_valid || inst_data_valid) return REFUSE_WRITE;
    for (int port = 0; port < NumPorts; port++) begin
      if (credits[port] == 0) return REFUSE_CREDIT;
    end
    if (hold_prev) return REFUSE_HOLD;
    return TAKE;
  endfunction

  task automatic check_launch();
    bit keep;
    bit matched;
    bit taken;
    launch_verdict_e verdict;
    keep = 0;
    if (launch_taken_prev) begin
      matched = commit.valid && commit.outcome == OUT_RD_HIT && commit.set == launch_prev.set &&
                commit.way == launch_prev.way && commit.crit_beat == launch_prev.beat &&
                commit.beat_mask[launch_prev.beat];
      keep = matched && !(commit_work_prev && !rewrite_commit_prev) &&
             credits_prev[commit.port] != 0 && (dut.u_seq.opq_count == 0 || rewrite_alone());
      if (keep != dut.u_seq.launch_keep) begin
        fail($sformatf(
             "launch of set %0d way %0d beat %0d: rule says %s, the data unit %s",
             launch_prev.set,
             launch_prev.way,
             launch_prev.beat,
             keep ? "keep" : "drop",
             dut.u_seq.launch_keep ? "kept it" : "dropped it"
             ));
      end
      if (keep) begin
        launches_kept++;
        if (dut.u_seq.opq_count != 0) begin
          kept_past_rcw++;
          if (commit.beat_mask == 2'b11) kept_past_rcw_two++;
        end
        if (presented_timing == null)
          fail("launch kept by a commit that is no read of the testbench");
        else presented_timing.kept = 1;
      end else begin
        launches_dropped++;
        exp_bank_reads++;
        if (matched && commit_work_prev) dropped_data_op++;
      end
    end
    if (presented_timing != null) begin
      presented_timing.commit_cycle = commit_cycle;
    end

    verdict = launch.valid ? flag_prev : NO_LAUNCH;
    verdicts[int'(verdict)]++;
    if (launch.valid && verdict == REFUSE_WRITE && flag_merge_only) refused_merge++;
    taken = (verdict == TAKE);
    if (taken != dut.u_seq.launch_take) begin
      fail($sformatf(
           "launch of set %0d way %0d beat %0d: rule says %s, the data unit %s",
           launch.set,
           launch.way,
           launch.beat,
           verdict.name(),
           dut.u_seq.launch_take ? "took it" : "did not take it"
           ));
    end
    if (taken) begin
      launches_taken++;
      if (dut.u_seq.opq_count != 0) taken_rcw_queued++;
      if (rewrite_beat(dut.u_seq.a_valid_q, dut.u_seq.a_q)) taken_rcw_flight++;
      else if (rewrite_beat(dut.u_seq.g_valid_q, dut.u_seq.g_q)) taken_rcw_flight++;
      else if (rewrite_beat(dut.u_seq.d_valid_q, dut.u_seq.d_q)) taken_rcw_flight++;
      else if (rewrite_beat(dut.u_seq.s1_valid_q, dut.u_seq.s1_q)) taken_rcw_flight++;
    end
    if ($test$plusargs("trace") && (launch.valid || launch_taken_prev)) begin
      $display("%0d launch set %0d way %0d beat %0d %s, last launch %s", cycles, launch.set,
               launch.way, launch.beat, verdict.name(),
               !launch_taken_prev ? "none" : keep ? "kept" : "dropped");
    end
    launch_taken_prev = taken;
    launch_prev       = launch;
  endtask

  task automatic check_outputs();
    bit rewrite_start;
    check_launch();
    rewrite_start = dut.u_seq.beat_go && dut.u_seq.uop == UOP_RCW && !dut.u_seq.step_q;
    if (rewrite_commit(commit)) last_rcw_commit = cycles;
    if (err_evt.valid) err_events++;
    if (rewrite_start) begin
      rcw_starts++;
      last_rcw_start = cycles;
      if (rewrite_held()) fail("rewrite started while a read may launch");
    end
    if (dut.bank_read) bank_reads++;
    if (dut.u_seq.launch_take) bank_reads++;
    if (dut.u_seq.head_valid && dut.u_seq.uop_valid && dut.u_seq.uop_bank_read &&
        !dut.u_seq.bank_free && dut.m_valid && dut.m_bank == dut.u_seq.head_bank &&
        dut.u_write.m_row_q == {dut.u_seq.head.set[SET_W-1:DATA_BANK_W], dut.u_seq.head.way,
                                dut.u_seq.uop_beat}) begin
      held_merge_row++;
    end
    if (dut.u_seq.skip_now && dut.u_seq.uop_go) passes++;
    if (dut.u_seq.reserve) begin
      if (credits[dut.u_seq.reserve_port] == 0) fail("reservation without a credit");
      else credits[dut.u_seq.reserve_port]--;
      reserved[dut.u_seq.reserve_port]++;
    end
    if (dut.u_seq.hold_q && dut.u_seq.head_valid && dut.u_seq.uop_valid &&
        dut.u_seq.uop == UOP_READ && !dut.u_seq.uop_go) begin
      hold_seen++;
    end
    if (merge_valid && !merge_ready) merge_wait_seen++;
    if (dut.merge_count == MergeSlots) merge_full_seen++;
    if (rsp_valid) begin
      if (reserved[rsp.port] == 0)
        fail($sformatf("response on port %0d was not reserved", rsp.port));
      else reserved[rsp.port]--;
      credit_due[rsp.port].push_back(cycles + 1 + ((busy_percent == 0) ? 0 : $urandom_range(
                                     0, busy_percent / 2)));
      if (first_rsp_cycle == 0) first_rsp_cycle = cycles;
      if (exp_rsp[rsp.port].size() == 0) begin
        fail($sformatf("unexpected response on port %0d", rsp.port));
      end else begin
        rd_rsp_t expected;
        read_timing timing;
        expected = exp_rsp[rsp.port].pop_front();
        timing   = exp_timing[rsp.port].pop_front();
        if (timing != null) begin
          int unsigned delay;
          delay = cycles - timing.commit_cycle;
          if (timing.kept && delay != LaunchedDelay) begin
            fail($sformatf(
                 "launched first beat on port %0d %0d cycles after its commit, expected %0d",
                 rsp.port,
                 delay,
                 LaunchedDelay
                 ));
          end
          if (!timing.kept && delay < IssuedDelay) begin
            fail(
              $sformatf(
              "first beat on port %0d %0d cycles after its commit without a launch", rsp.port, delay
              ));
          end
        end
        if (rsp.slot != expected.slot || rsp.beat != expected.beat || rsp.last != expected.last ||
            rsp.resp != expected.resp || rsp.poison != expected.poison) begin
          fail($sformatf(
               "response port %0d beat %0d resp %0d poison %b, expected beat %0d resp %0d poison %b",
               rsp.port,
               rsp.beat,
               rsp.resp,
               rsp.poison,
               expected.beat,
               expected.resp,
               expected.poison
               ));
        end
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          if (!expected.poison[word] && rsp.data[word*64+:64] != expected.data[word*64+:64]) begin
            fail($sformatf(
                 "response data port %0d beat %0d word %0d: %h expected %h",
                 rsp.port,
                 rsp.beat,
                 word,
                 rsp.data[word*64+:64],
                 expected.data[word*64+:64]
                 ));
          end
        end
      end
    end

    if (wr_valid && wr_ready) begin
      if (exp_wb.size() == 0) begin
        fail("unexpected write-back beat");
      end else begin
        wb_beat_exp_t expected;
        expected = exp_wb.pop_front();
        if (wr_wb != expected.wb || wr_beat != expected.beat || wr_data.strb != expected.data.strb ||
            wr_data.poison != expected.data.poison) begin
          fail($sformatf(
               "write-back beat wb %0d beat %0d poison %b, expected wb %0d beat %0d poison %b",
               wr_wb,
               wr_beat,
               wr_data.poison,
               expected.wb,
               expected.beat,
               expected.data.poison
               ));
        end
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          if (!expected.data.poison[word] && expected.data.strb[word*8+:8] != '0 &&
              wr_data.data[word*64+:64] != expected.data.data[word*64+:64]) begin
            fail($sformatf("write-back data word %0d", word));
          end
        end
      end
    end

    if (merge_valid && merge_ready) begin
      if (exp_merge.size() == 0) begin
        fail("unexpected merge beat");
      end else begin
        merge_exp_t expected;
        expected = exp_merge.pop_front();
        if (merge_mshr != expected.mshr || merge_beat != expected.beat || merge_data != expected.data) begin
          fail("merge beat mismatch");
        end
      end
    end

    if (inst_rd_valid && inst_rd_ready) begin
      inst_pipe_valid[0] = 1'b1;
      inst_pipe_data[0]  = mshr_line[inst_rd_mshr][inst_rd_beat];
    end

    if (release_valid) begin
      if (exp_release.size() == 0) begin
        fail("unexpected release");
      end else begin
        release_exp_t expected;
        expected = exp_release.pop_front();
        if (release_slot != expected.slot || release_port != expected.port)
          fail("release mismatch");
        free_slots.push_back(release_slot);
      end
    end

    if (rcw_valid && rcw_ready) begin
      int found;
      found = -1;
      for (int index = 0; index < exp_rcw.size() && index < Window && found < 0; index++) begin
        if (exp_rcw[index] == rcw) found = index;
      end
      if (found < 0) begin
        fail("unexpected rewrite request");
      end else begin
        exp_rcw.delete(found);
        rcw_todo.push_back(rcw);
      end
    end

    if (err_evt.valid) begin
      int found;
      found = -1;
      for (int index = 0; index < exp_err.size() && index < Window && found < 0; index++) begin
        if (err_evt.kind == exp_err[index].kind && err_evt.set == exp_err[index].set &&
            err_evt.way == exp_err[index].way && err_evt.line == exp_err[index].line) begin
          found = index;
        end
      end
      if (found < 0 || err_evt.syndrome == '0) begin
        fail(
          $sformatf(
          "unexpected error event kind %0d set %0d way %0d", err_evt.kind, err_evt.set, err_evt.way
          ));
      end else begin
        exp_err.delete(found);
      end
    end

    flag_prev        = flag_rule();
    commit_work_prev = data_work(commit);
    rewrite_commit_prev = rewrite_commit(commit);
    hold_prev        = rsp_hold;
    rcw_wait         = !rewrite_waits() ? 0 : (rcw_wait < RcwHoldMax) ? rcw_wait + 1 : rcw_wait;
    ahead_prev       = read_ahead;
    for (int port = 0; port < NumPorts; port++) credits_prev[port] = credits[port];
  endtask

  // LAUNCH TESTS
  function automatic void expect_count(string what, int unsigned count, int unsigned expected);
    if (count != expected) fail($sformatf("%s: %0d, expected %0d", what, count, expected));
  endfunction

  function automatic void expect_seen(string what, int unsigned count);
    $display("%s: %0d", what, count);
    if (count == 0) fail($sformatf("no %s", what));
  endfunction

  // Hit reads across one bank and across banks. With two idle cycles between commits every
  // read of one beat is launched and kept. Back to back, a launch behind a commit with data
  // work is refused or dropped, and every read still returns.
  task automatic test_launch_stream();
    int unsigned kept;
    busy_percent  = 0;
    stall_percent = 0;
    for (int run = 0; run < 4; run++) begin
      drain();
      kept = launches_kept;
      for (int index = 0; index < 200; index++) begin
        int set;
        set = (run % 2 == 0) ? 1 + 4 * (index % 2) : $urandom_range(0, UsedSets - 1);
        do_read(set, $urandom_range(0, UsedWays - 1), LAUNCH_MATCH, 1);
        if (run < 2) idle_cycles(2);
      end
      drain();
      if (run < 2) begin
        expect_count(
          (run == 0) ? "spaced reads to one bank launched" : "spaced reads across banks launched",
          launches_kept - kept, 200);
      end else begin
        $display("back-to-back reads %s: %0d launches kept",
                 (run == 2) ? "to one bank" : "across banks", launches_kept - kept);
      end
    end
    if (!tag_bit) expect_seen("launches dropped behind a commit with data work", dropped_data_op);

    // Spaced reads while no entry goes back, until a port runs out of credits
    drain();
    credit_freeze_until = cycles + 150;
    while (cycles < credit_freeze_until) begin
      do_read($urandom_range(0, UsedSets - 1), $urandom_range(0, UsedWays - 1), LAUNCH_MATCH, 1);
      idle_cycles(2);
    end
    drain();

    // Spaced reads launched right after a free slot request
    for (int index = 0; index < 20; index++) begin
      drain();
      hold_until = cycles + 2;
      idle_cycles(1);
      do_read($urandom_range(0, UsedSets - 1), $urandom_range(0, UsedWays - 1), LAUNCH_MATCH, 1);
    end
    drain();

    // Reads of one and two beats, then with writes of the same banks in between, under load
    for (int run = 0; run < 4; run++) begin
      busy_percent  = (run % 2) * 30;
      stall_percent = busy_percent;
      for (int index = 0; index < 400; index++) begin
        int set;
        int way;
        set = (run < 2) ? $urandom_range(0, UsedSets - 1) : 2 + 4 * $urandom_range(0, 1);
        way = $urandom_range(0, UsedWays - 1);
        if (run >= 2 && $urandom_range(0, 3) == 0) begin
          force_partial = $urandom_range(0, 1);
          do_write(OUT_WR_HIT, set, way);
          force_partial = 0;
        end else begin
          do_read(set, way, LAUNCH_MATCH, $urandom_range(1, 2));
        end
        idle_cycles($urandom_range(0, 2));
      end
      drain();
    end
    busy_percent  = 0;
    stall_percent = 0;
    expect_seen("launches refused for want of a credit", verdicts[REFUSE_CREDIT]);
    expect_seen("launches refused on a free slot request", verdicts[REFUSE_HOLD]);
  endtask

  // Merge beats that the MSHRs take in 40 percent of cycles, so that the landing fills,
  // with write-around and victim beats and launched and issued reads behind them.
  task automatic test_merge_landing();
    busy_percent  = 0;
    stall_percent = 60;
    for (int index = 0; index < 400; index++) begin
      int set;
      int way;
      int kind;
      int reads;
      set   = $urandom_range(0, UsedSets - 1);
      way   = $urandom_range(0, UsedWays - 1);
      kind  = $urandom_range(0, 3);
      reads = $urandom_range(1, 3);
      if ($urandom_range(0, 3) == 0) drain();
      case (kind)
        0, 1: do_write(OUT_WR_MERGE, set, way);
        2: do_write(OUT_WR_AROUND, set, way);
        default: do_victim_only(OUT_RD_MISS, set, way);
      endcase
      idle_cycles($urandom_range(0, 4));
      for (int read = 0; read < reads; read++) begin
        int read_set;
        launch_mode_e mode;
        read_set = ($urandom_range(0, 1) == 0) ? set : $urandom_range(0, UsedSets - 1);
        mode     = ($urandom_range(0, 3) == 0) ? LAUNCH_NONE : LAUNCH_MATCH;
        do_read(read_set, $urandom_range(0, UsedWays - 1), mode);
      end
      if ($urandom_range(0, 7) == 0) do_install(set, way, 1);
    end
    drain();
    stall_percent = 0;
    expect_seen("cycles with every merge landing entry taken", merge_full_seen);
    expect_seen("cycles with a landed merge beat waiting", merge_wait_seen);
  endtask

  // A read hit committed one cycle after the install of its line or after a write hit to
  // its beat, with its launch in the cycle of that commit. The launch must never return the
  // old data. Without the tag pipeline's bit it is taken and dropped, with it never offered.
  task automatic test_launch_r2();
    busy_percent  = 0;
    stall_percent = 0;
    for (int index = 0; index < 240; index++) begin
      int unsigned dropped;
      int unsigned kept;
      int unsigned taken;
      int set;
      int way;
      int beat;
      set  = $urandom_range(0, UsedSets - 1);
      way  = $urandom_range(0, UsedWays - 1);
      beat = $urandom_range(0, 1);
      drain();
      dropped = launches_dropped;
      kept    = launches_kept;
      taken   = launches_taken;
      case (index % 3)
        0: do_install(set, way, 1);
        default: begin
          force_partial = (index % 3 == 2);
          do_write(OUT_WR_HIT, set, way);
          force_partial = 0;
        end
      endcase
      do_read(set, way, LAUNCH_MATCH, $urandom_range(1, 2), beat);
      drain();
      expect_count("launches kept behind a commit with data work", launches_kept - kept, 0);
      expect_count("launches dropped behind a commit with data work", launches_dropped - dropped,
                   tag_bit ? 0 : 1);
      if (tag_bit)
        expect_count("launches taken behind a commit with data work", launches_taken - taken, 0);
    end
  endtask

  // Launches that their commit does not keep
  task automatic test_launch_drop();
    busy_percent  = 0;
    stall_percent = 0;
    for (int index = 0; index < 120; index++) begin
      int unsigned dropped;
      int unsigned kept;
      int unsigned held;
      int set;
      int way;
      int beat;
      int kind;
      set = $urandom_range(0, UsedSets - 1);
      way = $urandom_range(0, UsedWays - 1);
      beat = $urandom_range(0, 1);
      drain();
      dropped = launches_dropped;
      kept    = launches_kept;
      case (index % 6)
        0, 1: begin
          // T4 holds the op, then commits it
          relaunch = index % 2;
          do_read(set, way, LAUNCH_HOLD);
          held     = last_t4_hold;
          relaunch = -1;
          drain();
          expect_count("launches dropped on a T4 hold", launches_dropped - dropped,
                       (index % 2) ? held : 1);
          expect_count("launches kept after a T4 hold", launches_kept - kept, index % 2);
        end
        2: begin
          // The hit way is corrected at T4. The launched row holds an uncorrectable word,
          // which must never be logged or returned.
          int other;
          other = (way + $urandom_range(1, UsedWays - 1)) % UsedWays;
          if (model_state[set][other][beat][0] == W_CLEAN) begin
            inject(set, other, beat, 0, 2);
            inject_count++;
          end
          t4_launch   = '{valid: 1'b1, set: SET_W'(set), way: WAY_W'(other), beat: beat[0]};
          t4_relaunch = 1'b1;
          do_read(set, way, LAUNCH_NONE, 0, beat);
          drain();
          expect_count("launches dropped on a corrected way", launches_dropped - dropped, 1);
        end
        3: begin
          // The op commits with another outcome: exclusive failure, hazard or write
          kind        = $urandom_range(0, 3);
          t4_launch   = '{valid: 1'b1, set: SET_W'(set), way: WAY_W'(way), beat: beat[0]};
          t4_relaunch = 1'b1;
          case (kind)
            0: do_excl_fail();
            1: do_nothing();
            2: do_write(OUT_WR_HIT, set, way);
            default: do_victim_only(OUT_RD_MISS, set, way);
          endcase
          drain();
          expect_count("launches dropped on another outcome", launches_dropped - dropped, 1);
        end
        4: begin
          do_read(set, way, LAUNCH_OTHER_BEAT);
          drain();
          expect_count("launches of a beat that is not first", launches_dropped - dropped, 1);
        end
        default: begin
          // A free slot request in the launch cycle does not drop the launch
          do_read(set, way, LAUNCH_MATCH);
          block_room_cycle = cycles + 1;
          drain();
          expect_count("launches kept with a free slot request", launches_kept - kept, 1);
        end
      endcase
    end
  endtask

  // A launched read right behind an install, a read-modify-write or a read-correct-write
  // of its own row, at every distance
  task automatic test_launch_behind();
    busy_percent  = 0;
    stall_percent = 0;
    for (int index = 0; index < 360; index++) begin
      int set;
      int way;
      int beat;
      set  = $urandom_range(0, UsedSets - 1);
      way  = $urandom_range(0, UsedWays - 1);
      beat = $urandom_range(0, 1);
      drain();
      case (index % 3)
        0: do_install(set, way, 1);
        1: begin
          force_partial = 1;
          do_write(OUT_WR_HIT, set, way);
          force_partial = 0;
        end
        default: begin
          if (model_state[set][way][beat][1] == W_CLEAN) begin
            inject(set, way, beat, 1, 1);
            inject_count++;
          end
          do_rcw(set, way, line_of_op(set));
        end
      endcase
      idle_cycles((index / 3) % 12);
      do_read(set, way, LAUNCH_MATCH, $urandom_range(1, 2), beat);
    end
    drain();
    expect_seen("launches refused behind a queued op", verdicts[REFUSE_QUEUE]);
    expect_seen("launches refused on a write between F and W", verdicts[REFUSE_WRITE]);
    expect_seen("launches refused on a write in M alone", refused_merge);
    if (!tag_bit) expect_seen("launches dropped behind a commit with data work", dropped_data_op);
  endtask

  // Issued and launched reads of the row of a partial write, at every distance, so that
  // some are held at S0 while the merged beat waits in M
  task automatic test_rmw_behind();
    busy_percent  = 0;
    stall_percent = 0;
    for (int index = 0; index < 240; index++) begin
      int set;
      int way;
      set = $urandom_range(0, UsedSets - 1);
      way = $urandom_range(0, UsedWays - 1);
      drain();
      force_partial = 1;
      do_write(OUT_WR_HIT, set, way);
      force_partial = 0;
      idle_cycles((index / 2) % 12);
      do_read(set, way, (index % 2) ? LAUNCH_MATCH : LAUNCH_NONE, $urandom_range(1, 2));
    end
    drain();
    expect_seen("reads held at S0 on the row of the write in M", held_merge_row);
    expect_seen("launches refused on a write in M alone", refused_merge);
  endtask

  // Correctable and uncorrectable words read through the launch
  task automatic test_launch_errors();
    int unsigned corrected;
    int unsigned poisoned;
    busy_percent  = 0;
    stall_percent = 0;
    corrected     = 0;
    poisoned      = 0;
    for (int index = 0; index < 120; index++) begin
      int unsigned kept;
      int set;
      int way;
      int beat;
      int word;
      int flips;
      set   = $urandom_range(0, UsedSets - 1);
      way   = $urandom_range(0, UsedWays - 1);
      beat  = $urandom_range(0, 1);
      word  = $urandom_range(0, 3);
      flips = $urandom_range(1, 2);
      drain();
      if (model_state[set][way][beat][word] != W_CLEAN) continue;
      inject(set, way, beat, word, flips);
      inject_count++;
      kept = launches_kept;
      do_read(set, way, LAUNCH_MATCH, $urandom_range(1, 2), beat);
      drain();
      expect_count("launches kept on a planted error", launches_kept - kept, 1);
      if (flips == 1) corrected++;
      else poisoned++;
      while (rcw_todo.size() != 0) begin
        rcw_req_t request;
        request = rcw_todo.pop_front();
        do_rcw(int'(request.set), int'(request.way), request.line);
        drain();
      end
    end
    expect_seen("launched reads of a correctable word", corrected);
    expect_seen("launched reads of an uncorrectable word", poisoned);
  endtask

  // Launched reads one to seven commits behind a scrub or rewrite, with read_ahead as the
  // tag pipeline drives it. Up to three commits behind, the scrub is held and the read
  // passes it. Further behind, the read meets the scrub beats between F and W. The read is
  // kept in every case, and reports a planted error only as it would after the scrub. A
  // read of another set, of the planted beat, of both beats with the error in the second
  // one, and of a rewrite's line with an uncorrectable or a correctable word are taken in
  // turn. A rewrite leaves an uncorrectable word in a beat without a correctable one, so
  // that both the rewrite and the read report it.
  task automatic test_scrub_pass();
    int unsigned same_line_quiet;
    busy_percent    = 0;
    stall_percent   = 0;
    ahead_percent   = 0;
    same_line_quiet = 0;
    for (int index = 0; index < 420; index++) begin
      int unsigned kept;
      int unsigned passed;
      int unsigned events;
      int distance;
      int kind;
      int set;
      int way;
      int beat;
      int word;
      int flips;
      int read_set;
      int read_way;
      int beats;
      int crit;
      bit planted;
      distance = 1 + index % 7;
      kind     = (index / 7) % 6;
      set      = $urandom_range(1, UsedSets - 1);
      way      = $urandom_range(0, UsedWays - 1);
      beat     = $urandom_range(0, 1);
      word     = $urandom_range(0, 3);
      flips    = (kind inside {1, 5}) ? 1 : (kind inside {2, 4}) ? 2 : $urandom_range(1, 2);
      read_set = set;
      read_way = way;
      beats    = $urandom_range(1, 2);
      crit     = beat;
      case (kind)
        0: begin
          read_set = 1 + (set + $urandom_range(0, UsedSets - 3)) % (UsedSets - 1);
          read_way = $urandom_range(0, UsedWays - 1);
          crit     = $urandom_range(0, 1);
        end
        3: begin
          beats = 2;
          crit  = !beat;
        end
        default: ;
      endcase
      drain();
      planted = (model_state[set][way][beat][word] == W_CLEAN);
      if (planted) begin
        inject(set, way, beat, word, flips);
        inject_count++;
      end
      kept   = launches_kept;
      passed = kept_past_rcw;
      events = err_events;
      read_coming(3 + distance);
      idle_cycles(2);
      if (kind >= 4) do_rcw(set, way, line_of_op(set));
      else do_scrub(set, way);
      idle_cycles(distance - 1);
      do_read(read_set, read_way, LAUNCH_MATCH, beats, crit);
      drain();
      expect_count("launches kept behind a scrub", launches_kept - kept, 1);
      expect_count("reads passing a held scrub", kept_past_rcw - passed, (distance <= 3) ? 1 : 0);
      expect_count("error events of a scrub and a read", err_events - events,
                   !planted ? 0 : (kind == 4) ? 2 : (kind == 5) ? 0 : 1);
      if (planted && kind != 0) same_line_quiet++;

      // the scrub has repaired or poisoned the row
      events = err_events;
      do_read(set, way, LAUNCH_NONE, 2);
      drain();
      expect_count("error events after a scrub", err_events - events,
                   (planted && kind == 4) ? 1 : 0);

      // a rewrite leaves the uncorrectable word for the next scrub
      if (kind == 4) begin
        do_scrub(set, way);
        drain();
      end
    end
    ahead_percent = 30;
    expect_seen("reads of a planted error passing or meeting its scrub", same_line_quiet);
    expect_seen("launches kept ahead of a scrub with a second beat", kept_past_rcw_two);
  endtask

  // With read_ahead held high, a scrub or rewrite alone starts exactly RcwHoldMax cycles
  // after its commit, and no more than two cycles later with launched reads passing it. A
  // read that does not pass ends the hold early, because it queues behind the rewrite.
  task automatic test_scrub_hold();
    busy_percent  = 0;
    stall_percent = 0;
    ahead_percent = 100;
    for (int index = 0; index < 80; index++) begin
      int unsigned starts;
      int unsigned delay;
      int set;
      int way;
      bit reads;
      set   = $urandom_range(1, UsedSets - 1);
      way   = $urandom_range(0, UsedWays - 1);
      reads = (index % 2 == 1);
      drain();
      starts = rcw_starts;
      if (index % 4 < 2) do_scrub(set, way);
      else do_rcw(set, way, line_of_op(set));
      if (reads) begin
        for (int read = 0; read < 6; read++) begin
          do_read($urandom_range(0, UsedSets - 1), $urandom_range(0, UsedWays - 1), LAUNCH_MATCH,
                  $urandom_range(1, 2));
          idle_cycles($urandom_range(0, 2));
        end
      end
      drain();
      expect_count("rewrites started", rcw_starts - starts, 1);
      delay = last_rcw_start - last_rcw_commit;
      if (reads) begin
        if (delay > RcwHoldMax + 2)
          fail($sformatf("rewrite started %0d cycles after its commit among reads", delay));
      end else begin
        expect_count("cycles from a rewrite commit to its start", delay, RcwHoldMax);
      end
    end
    ahead_percent = 30;
    expect_seen("launches kept ahead of a held rewrite", kept_past_rcw);
  endtask

  // Launched reads that pass a scrub or rewrite waiting alone and unstarted, whose port
  // field names another port, and where the variant lacks ports, often one of those. The
  // tag pipeline leaves such a stale port in walk steps and rewrites. Each read must be
  // kept on a credit of its own port and pass, and the rewrite must start after it.
  task automatic test_scrub_stale_port();
    int unsigned missing_port;
    busy_percent  = 0;
    stall_percent = 0;
    ahead_percent = 0;
    missing_port  = 0;
    for (int index = 0; index < 120; index++) begin
      int unsigned kept;
      int unsigned passed;
      int unsigned starts;
      int distance;
      int read_port;
      int stale_port;
      int set;
      int way;
      distance   = 1 + index % 3;
      read_port  = $urandom_range(0, NumPorts - 1);
      stale_port = (read_port + 1 + (index / 3) % (MAX_PORTS - 1)) % MAX_PORTS;
      set        = $urandom_range(1, UsedSets - 1);
      way        = $urandom_range(0, UsedWays - 1);
      drain();
      kept   = launches_kept;
      passed = kept_past_rcw;
      starts = rcw_starts;
      read_coming(3 + distance);
      idle_cycles(2);
      if (index % 2 == 0) do_scrub(set, way, stale_port);
      else do_rcw(set, way, line_of_op(set), stale_port);
      idle_cycles(distance - 1);
      do_read($urandom_range(1, UsedSets - 1), $urandom_range(0, UsedWays - 1), LAUNCH_MATCH,
              $urandom_range(1, 2), -1, read_port);
      drain();
      expect_count("launches kept past a rewrite of a stale port", launches_kept - kept, 1);
      expect_count("reads passing a rewrite of a stale port", kept_past_rcw - passed, 1);
      expect_count("rewrites started", rcw_starts - starts, 1);
      if (last_rcw_start <= commit_cycle) fail("rewrite started before the read that passed it");
      if (stale_port >= NumPorts) missing_port++;
    end
    ahead_percent = 30;
    $display("reads passing a rewrite that names a port the variant lacks: %0d", missing_port);
    if (NumPorts < MAX_PORTS && missing_port == 0)
      fail("no rewrite named a port the variant lacks");
  endtask

  // STIMULUS
  initial begin
    int unsigned seed;
    int unsigned ops;
    int unsigned injections;
    int latency;
    string test_name;

    errors         = 0;
    cycles         = 0;
    bank_reads     = 0;
    passes         = 0;
    exp_bank_reads = 0;
    op_count       = 0;
    inject_count   = 0;
    scrub_count    = 0;
    install_count  = 0;
    first_rsp_cycle = 0;
    launches_taken = 0;
    launches_kept  = 0;
    launches_dropped = 0;
    launch_taken_prev = 1'b0;
    launch_prev    = '0;
    dropped_data_op = 0;
    merge_full_seen = 0;
    merge_wait_seen = 0;
    hold_seen      = 0;
    since_reset    = 0;
    flag_prev      = FLAG_RESET;
    flag_merge_only = 1'b0;
    commit_work_prev = 1'b0;
    rewrite_commit_prev = 1'b0;
    hold_prev      = 1'b0;
    ahead_prev     = 1'b0;
    rcw_wait       = 0;
    taken_rcw_queued = 0;
    taken_rcw_flight = 0;
    kept_past_rcw  = 0;
    kept_past_rcw_two = 0;
    rcw_starts     = 0;
    last_rcw_start = 0;
    last_rcw_commit = 0;
    err_events     = 0;
    drive_count    = 0;
    refused_merge  = 0;
    held_merge_row = 0;
    relaunch       = -1;
    force_partial  = 1'b0;
    block_room_cycle = 0;
    hold_until     = 0;
    credit_freeze_until = 0;
    t4_launch      = '0;
    t4_hold        = 0;
    t4_relaunch    = 1'b0;
    pending_valid  = 1'b0;
    pending_timing = null;
    presented_timing = null;
    foreach (verdicts[index]) verdicts[index] = 0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = (test_name == "") ? 6000 : 0;
    if (!$value$plusargs("launch=%d", launch_percent)) launch_percent = 0;
    if (!$value$plusargs("ahead=%d", ahead_percent)) ahead_percent = 30;
    if (!$value$plusargs("inject=%d", injections)) injections = 0;
    if (!$value$plusargs("inst_latency=%d", inst_latency)) inst_latency = 1;
    tag_bit = $test$plusargs("tag_bit");
    void'($urandom(seed));
    for (int stage = 0; stage < 8; stage++) inst_pipe_valid[stage] = 1'b0;
    for (int slot = 0; slot < WdbLines; slot++) free_slots.push_back(WDB_W'(slot));

    busy_percent = 0;
    stall_percent = 0;
    commit       = '0;
    launch       = '0;
    read_ahead   = 1'b0;
    wdb_we       = 1'b0;
    wdb_slot     = '0;
    wdb_beat     = 1'b0;
    wdb_data     = '0;
    rst_n        = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // every line of the model starts from an install
    for (int set = 0; set < UsedSets; set++) begin
      for (int way = 0; way < UsedWays; way++) do_install(set, way, 0);
    end
    drain();

    // Unloaded hit latency: the response follows the commit after S0, F, A, G, D and S1, or
    // two cycles sooner when the read was launched at T4.
    first_rsp_cycle = 0;
    do_read(1, 2);
    drain();
    latency = first_rsp_cycle - commit_cycle;
    $display("hit read: response %0d cycle(s) after the commit", latency);
    if (latency != IssuedDelay) begin
      fail($sformatf("hit response latency %0d, expected %0d", latency, IssuedDelay));
    end
    first_rsp_cycle = 0;
    do_read(1, 2, LAUNCH_MATCH);
    drain();
    latency = first_rsp_cycle - commit_cycle;
    $display("launched hit read: response %0d cycle(s) after the commit", latency);
    if (latency != LaunchedDelay) begin
      fail($sformatf("launched hit response latency %0d, expected %0d", latency, LaunchedDelay));
    end

    // poison plus one flip must never read as clean data
    do_install(0, 0, 0, 4'b0101);
    drain();
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        if (model_state[0][0][beat][word] == W_POISON) begin
          inject(0, 0, beat, word, 1);
          inject_count++;
        end
      end
    end
    do_read(0, 0);
    drain();

    case (test_name)
      "": ;
      "launch_stream": test_launch_stream();
      "merge_landing": test_merge_landing();
      "launch_r2": test_launch_r2();
      "launch_drop": test_launch_drop();
      "launch_behind": test_launch_behind();
      "rmw_behind": test_rmw_behind();
      "launch_errors": test_launch_errors();
      "scrub_pass": test_scrub_pass();
      "scrub_hold": test_scrub_hold();
      "scrub_stale_port": test_scrub_stale_port();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    // random stream
    for (int index = 0; index < ops; index++) begin
      int set;
      int way;
      int choice;
      if (index % 500 == 0) begin
        busy_percent  = $urandom_range(0, 3) * 15;
        stall_percent = busy_percent;
      end
      if (injections != 0 && $urandom_range(0, ops / injections) == 0) random_injection();
      if (rcw_todo.size() != 0 && $urandom_range(0, 3) == 0) begin
        rcw_req_t request;
        request = rcw_todo.pop_front();
        do_rcw(int'(request.set), int'(request.way), request.line);
        continue;
      end
      set    = $urandom_range(0, UsedSets - 1);
      way    = $urandom_range(0, UsedWays - 1);
      choice = $urandom_range(0, 99);
      // A launch that the next op's commit does not keep
      if (choice >= 35 && $urandom_range(0, 99) < launch_percent / 4) begin
        t4_launch   = '{valid: 1'b1, set: SET_W'(set), way: WAY_W'(way), beat: 1'($urandom)};
        t4_relaunch = 1'b1;
      end
      if (choice < 35) do_read(set, way, pick_launch());
      else if (choice < 50) do_write(OUT_WR_HIT, set, way);
      else if (choice < 55) do_write(OUT_WR_MISS_FULL, set, way);
      else if (choice < 60) do_write(OUT_WR_MISS_PARTIAL, set, way);
      else if (choice < 65) do_write(OUT_WR_MERGE, set, way);
      else if (choice < 70) do_write(OUT_WR_AROUND, set, way);
      else if (choice < 73) do_excl_fail();
      else if (choice < 78) do_victim_only(OUT_RD_MISS, set, way);
      else if (choice < 80) do_victim_only(OUT_FLUSH_CLEAN, set, way);
      else if (choice < 88) do_install(set, way, 1);
      else if (choice < 92) do_rcw(set, way, line_of_op(set));
      else if (choice < 95) do_scrub(set, way);
      else do_nothing();
    end

    while (rcw_todo.size() != 0) begin
      rcw_req_t request;
      drain();
      request = rcw_todo.pop_front();
      do_rcw(int'(request.set), int'(request.way), request.line);
    end
    busy_percent  = 0;
    stall_percent = 0;
    drain();

    // RESET BETWEEN OPS
    // The array keeps its contents over a reset, so the model carries on. The
    // first op after the reset has a victim, which must still read its beats.
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    do_victim_only(OUT_RD_MISS, 1, 1);
    do_read(1, 1);
    drain();

    // LEFTOVERS
    for (int port = 0; port < NumPorts; port++) begin
      if (exp_rsp[port].size() != 0)
        fail($sformatf("%0d responses missing on port %0d", exp_rsp[port].size(), port));
      if (reserved[port] != 0)
        fail($sformatf("%0d reservations unused on port %0d", reserved[port], port));
    end
    if (exp_wb.size() != 0) fail($sformatf("%0d write-back beats missing", exp_wb.size()));
    if (exp_merge.size() != 0) fail($sformatf("%0d merge beats missing", exp_merge.size()));
    if (exp_release.size() != 0) fail($sformatf("%0d releases missing", exp_release.size()));
    if (exp_err.size() != 0) fail($sformatf("%0d error events missing", exp_err.size()));
    if (exp_rcw.size() != 0) fail($sformatf("%0d rewrite requests missing", exp_rcw.size()));
    if (bank_reads != exp_bank_reads) begin
      fail($sformatf("%0d bank reads, the model needs %0d", bank_reads, exp_bank_reads));
    end

    if (test_name == "" && scrub_count == 0) fail("no scrub was committed");
    if (launch_percent != 0 && launches_kept == 0) fail("no launch was kept");
    $display(
      "%0d commits, %0d injected errors, %0d scrubs, %0d bank reads, %0d reads passed, %0d cycles, %0d errors",
      op_count, inject_count, scrub_count, bank_reads, passes, cycles, errors);
    $display("launches: %0d taken, %0d kept, %0d dropped", launches_taken, launches_kept,
             launches_dropped);
    $display(
      "rewrites: %0d started; launches taken with one queued %0d, with its beats in flight %0d; kept ahead of one %0d, %0d of them with two beats",
      rcw_starts, taken_rcw_queued, taken_rcw_flight, kept_past_rcw, kept_past_rcw_two);
    $display(
      "refused: %0d queue, %0d commit, %0d write, %0d credit, %0d hold; %0d dropped behind a commit with data work",
      verdicts[REFUSE_QUEUE], verdicts[REFUSE_WORK], verdicts[REFUSE_WRITE],
      verdicts[REFUSE_CREDIT], verdicts[REFUSE_HOLD], dropped_data_op);
    $display("merge landing full in %0d cycles, waiting in %0d; %0d hit reads held for a free slot",
             merge_full_seen, merge_wait_seen, hold_seen);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
