// Random commit streams through slc_data, checked against a word-level model of the array.
module tb_data;
  import slc_pkg::*;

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

  // DUT SIGNALS
  logic                  clk;
  logic                  rst_n;
  commit_t               commit;
  logic                  data_ready;
  logic                  wdb_we;
  logic [WDB_W-1:0]      wdb_slot;
  logic                  wdb_beat;
  beat_t                 wdb_data;
  logic                  release_valid;
  logic [WDB_W-1:0]      release_slot;
  logic [PORT_W-1:0]     release_port;
  logic [NumPorts-1:0]   rsp_room;
  logic                  rsp_reserve;
  logic [PORT_W-1:0]     rsp_reserve_port;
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
    .data_ready_o         (data_ready),
    .wdb_we_i             (wdb_we),
    .wdb_slot_i           (wdb_slot),
    .wdb_beat_i           (wdb_beat),
    .wdb_i                (wdb_data),
    .release_valid_o      (release_valid),
    .release_slot_o       (release_slot),
    .release_port_o       (release_port),
    .rsp_room_i           (rsp_room),
    .rsp_reserve_o        (rsp_reserve),
    .rsp_reserve_port_o   (rsp_reserve_port),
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
  int unsigned passes;
  int unsigned exp_bank_reads;
  int unsigned inst_latency;
  int unsigned op_count;
  int unsigned inject_count;
  int unsigned scrub_count;
  int unsigned install_count;
  int unsigned busy_percent;
  bit          ready_prev;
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
      0: return dut.u_array.g_bank[0].g_part[0].u_ram.memory_q[row & 2047];
      1: return dut.u_array.g_bank[0].g_part[1].u_ram.memory_q[row & 2047];
      2: return dut.u_array.g_bank[0].g_part[2].u_ram.memory_q[row & 2047];
      3: return dut.u_array.g_bank[0].g_part[3].u_ram.memory_q[row & 2047];
      4: return dut.u_array.g_bank[1].g_part[0].u_ram.memory_q[row & 2047];
      5: return dut.u_array.g_bank[1].g_part[1].u_ram.memory_q[row & 2047];
      6: return dut.u_array.g_bank[1].g_part[2].u_ram.memory_q[row & 2047];
      7: return dut.u_array.g_bank[1].g_part[3].u_ram.memory_q[row & 2047];
      8: return dut.u_array.g_bank[2].g_part[0].u_ram.memory_q[row & 2047];
      9: return dut.u_array.g_bank[2].g_part[1].u_ram.memory_q[row & 2047];
      10: return dut.u_array.g_bank[2].g_part[2].u_ram.memory_q[row & 2047];
      11: return dut.u_array.g_bank[2].g_part[3].u_ram.memory_q[row & 2047];
      12: return dut.u_array.g_bank[3].g_part[0].u_ram.memory_q[row & 2047];
      13: return dut.u_array.g_bank[3].g_part[1].u_ram.memory_q[row & 2047];
      14: return dut.u_array.g_bank[3].g_part[2].u_ram.memory_q[row & 2047];
      default: return dut.u_array.g_bank[3].g_part[3].u_ram.memory_q[row & 2047];
    endcase
  endfunction

  task automatic set_bank_row(int bank, int row, logic [287:0] value);
    case (bank * 4 + (row >> 11))
      0: dut.u_array.g_bank[0].g_part[0].u_ram.memory_q[row & 2047] = value;
      1: dut.u_array.g_bank[0].g_part[1].u_ram.memory_q[row & 2047] = value;
      2: dut.u_array.g_bank[0].g_part[2].u_ram.memory_q[row & 2047] = value;
      3: dut.u_array.g_bank[0].g_part[3].u_ram.memory_q[row & 2047] = value;
      4: dut.u_array.g_bank[1].g_part[0].u_ram.memory_q[row & 2047] = value;
      5: dut.u_array.g_bank[1].g_part[1].u_ram.memory_q[row & 2047] = value;
      6: dut.u_array.g_bank[1].g_part[2].u_ram.memory_q[row & 2047] = value;
      7: dut.u_array.g_bank[1].g_part[3].u_ram.memory_q[row & 2047] = value;
      8: dut.u_array.g_bank[2].g_part[0].u_ram.memory_q[row & 2047] = value;
      9: dut.u_array.g_bank[2].g_part[1].u_ram.memory_q[row & 2047] = value;
      10: dut.u_array.g_bank[2].g_part[2].u_ram.memory_q[row & 2047] = value;
      11: dut.u_array.g_bank[2].g_part[3].u_ram.memory_q[row & 2047] = value;
      12: dut.u_array.g_bank[3].g_part[0].u_ram.memory_q[row & 2047] = value;
      13: dut.u_array.g_bank[3].g_part[1].u_ram.memory_q[row & 2047] = value;
      14: dut.u_array.g_bank[3].g_part[2].u_ram.memory_q[row & 2047] = value;
      default: dut.u_array.g_bank[3].g_part[3].u_ram.memory_q[row & 2047] = value;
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
  commit_t next_commit;
  bit      next_commit_valid;

  task automatic wait_cycle();
    @(negedge clk);
  endtask

  task automatic send_commit(commit_t value);
    do begin
      wait_cycle();
      commit = '0;
    end while (!ready_prev);
    commit = value;
    commit_cycle = cycles;
    if ($test$plusargs("trace")) begin
      $display("%0d commit %s set %0d way %0d mask %b crit %0d port %0d victim %0d slot %0d",
               cycles, value.outcome.name(), value.set, value.way, value.beat_mask,
               value.crit_beat, value.port, value.victim, value.wdb_slot);
    end
    op_count++;
  endtask

  task automatic take_slot(output logic [WDB_W-1:0] slot);
    while (free_slots.size() == 0) begin
      wait_cycle();
      commit = '0;
      wdb_we = 1'b0;
    end
    slot = free_slots.pop_front();
  endtask

  task automatic fill_wdb(logic [WDB_W-1:0] slot, logic [BEATS-1:0] mask, beat_t line_data[BEATS]);
    for (int beat = 0; beat < BEATS; beat++) begin
      if (mask[beat]) begin
        wait_cycle();
        commit   = '0;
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

  task automatic do_read(int set, int way);
    commit_t value;
    int beats [$];
    value = base_commit(OUT_RD_HIT, set, way);
    value.excl = ($urandom_range(0, 7) == 0);
    if (value.beat_mask == 2'b11) begin
      beats = '{int'(value.crit_beat), int'(!value.crit_beat)};
    end else begin
      beats = '{int'(value.beat_mask[1])};
    end
    foreach (beats[index]) begin
      rd_rsp_t entry;
      bit any_ce;
      entry.port   = value.port;
      entry.slot   = value.rb_slot;
      entry.beat   = beats[index][0];
      entry.last   = (index == beats.size() - 1);
      entry.poison = read_beat(set, way, beats[index], 0, value.line, any_ce);
      entry.data   = model_data[set][way][beats[index]];
      entry.resp   = (entry.poison != '0) ? RESP_SLVERR : (value.excl ? RESP_EXOKAY : RESP_OKAY);
      exp_rsp[value.port].push_back(entry);
      if (any_ce) exp_rcw.push_back('{SET_W'(set), WAY_W'(way), value.line});
    end
    send_commit(value);
  endtask

  task automatic do_write(outcome_e outcome, int set, int way);
    commit_t value;
    beat_t line_data [BEATS];
    logic [WDB_W-1:0] slot;
    bit full;
    bit any_ce;
    value = base_commit(outcome, set, way);
    value.op = OP_WRITE;
    full = (outcome == OUT_WR_MISS_FULL) || ($urandom_range(0, 3) == 0);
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

  task automatic do_rcw(int set, int way, line_addr_t line);
    commit_t value;
    bit any_ce;
    value      = base_commit(OUT_RCW, set, way);
    value.op   = OP_RCW;
    value.line = line;
    for (int beat = 0; beat < BEATS; beat++) begin
      void'(read_beat(set, way, beat, 1, line, any_ce));
      if (any_ce) settle_beat(set, way, beat);
    end
    send_commit(value);
  endtask

  // Walker scrub: like a rewrite, but a beat with an uncorrectable word is written back as
  // poison too, and correctable errors are logged.
  task automatic do_scrub(int set, int way);
    commit_t value;
    bit any_ce;
    bit any_ue;
    value       = base_commit(OUT_WALK, set, way);
    value.op    = OP_WALK;
    value.scrub = 1'b1;
    value.line  = line_of_op(set);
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
      commit = '0;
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
  always @(negedge clk) begin
    if (!rst_n) begin
      rsp_room      <= '1;
      rsp_hold      <= 1'b0;
      merge_ready   <= 1'b1;
      wr_ready      <= 1'b1;
      inst_rd_ready <= 1'b1;
      rcw_ready     <= 1'b1;
    end else begin
      for (int port = 0; port < NumPorts; port++) begin
        rsp_room[port] <= ($urandom_range(0, 99) >= busy_percent);
      end
      rsp_hold      <= ($urandom_range(0, 99) < busy_percent / 4);
      merge_ready   <= ($urandom_range(0, 99) >= busy_percent);
      wr_ready      <= ($urandom_range(0, 99) >= busy_percent);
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
    ready_prev = data_ready;
    if (rst_n) check_outputs();
  end

  task automatic check_outputs();
    if (dut.bank_read) bank_reads++;
    if (dut.u_seq.skip_now && dut.u_seq.uop_go) passes++;
    if (rsp_reserve) begin
      if (!rsp_room[rsp_reserve_port]) fail("reservation without room");
      reserved[rsp_reserve_port]++;
    end
    if (rsp_valid) begin
      if (reserved[rsp.port] == 0)
        fail($sformatf("response on port %0d was not reserved", rsp.port));
      else reserved[rsp.port]--;
      if (first_rsp_cycle == 0) first_rsp_cycle = cycles;
      if (exp_rsp[rsp.port].size() == 0) begin
        fail($sformatf("unexpected response on port %0d", rsp.port));
      end else begin
        rd_rsp_t expected;
        expected = exp_rsp[rsp.port].pop_front();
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
  endtask

  // STIMULUS
  initial begin
    int unsigned seed;
    int unsigned ops;
    int unsigned injections;
    int latency;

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
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 6000;
    if (!$value$plusargs("inject=%d", injections)) injections = 0;
    if (!$value$plusargs("inst_latency=%d", inst_latency)) inst_latency = 1;
    void'($urandom(seed));
    for (int stage = 0; stage < 8; stage++) inst_pipe_valid[stage] = 1'b0;
    for (int slot = 0; slot < WdbLines; slot++) free_slots.push_back(WDB_W'(slot));

    busy_percent = 0;
    commit       = '0;
    wdb_we       = 1'b0;
    wdb_slot     = '0;
    wdb_beat     = 1'b0;
    wdb_data     = '0;
    ready_prev   = 1'b0;
    rst_n        = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // every line of the model starts from an install
    for (int set = 0; set < UsedSets; set++) begin
      for (int way = 0; way < UsedWays; way++) do_install(set, way, 0);
    end
    drain();

    // unloaded hit latency: commit and access flops, macro read, response two cycles after the commit
    first_rsp_cycle = 0;
    do_read(1, 2);
    drain();
    latency = first_rsp_cycle - commit_cycle;
    $display("hit read: response %0d cycle(s) after the commit", latency);
    if (latency != 2) fail($sformatf("hit response latency %0d, expected 2", latency));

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

    // random stream
    for (int index = 0; index < ops; index++) begin
      int set;
      int way;
      int choice;
      if (index % 500 == 0) busy_percent = $urandom_range(0, 3) * 15;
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
      if (choice < 35) do_read(set, way);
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
    busy_percent = 0;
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

    if (scrub_count == 0) fail("no scrub was committed");
    $display(
      "%0d commits, %0d injected errors, %0d scrubs, %0d bank reads, %0d reads passed, %0d cycles, %0d errors",
      op_count, inject_count, scrub_count, bank_reads, passes, cycles, errors);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
