// One slice with a crossbar stand-in and a memory model: directed misses, hits and writes, then random traffic.
module tb_slice;
  import slc_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam int unsigned NumPorts = 2;
  localparam int unsigned SliceBits = 1;
  localparam bit HasStamp = 1'b0;
`else
  localparam int unsigned NumPorts = 4;
  localparam int unsigned SliceBits = 3;
  localparam bit HasStamp = 1'b1;
`endif
  localparam int unsigned WatchdogCycles = 300_000;
  // Request in, T0 to T4, commit, bank read, ECC and response queue
  localparam int unsigned HitCycles = 10;

  typedef logic [2*BEAT_W-1:0] line_data_t;
  typedef logic [2*BEAT_STRB_W-1:0] line_strb_t;

  typedef struct {
    line_addr_t       line;
    logic             crit;
    logic [MSHR_W-1:0] mshr;
    int unsigned      due;
  } fill_job_t;

  typedef struct {
    logic [WB_W-1:0] wb;
    int unsigned     due;
  } ack_job_t;

  typedef struct {
    line_addr_t       line;
    logic [BEATS-1:0] mask;
    logic             crit;
    line_data_t       data;
    int               beats_seen;
    int unsigned      sent;
  } read_exp_t;

  // DUT SIGNALS
  logic                          clk;
  logic                          rst_n = 1'b1;  // falls at time zero, so the reset stages see an edge
  logic                          rd_req_valid;
  rd_req_t                       rd_req;
  logic    [NumPorts-1:0]        rd_credit;
  logic                          wr_valid;
  wr_beat_t                      wr;
  logic    [NumPorts-1:0]        wr_credit;
  logic    [NumPorts-1:0]        rsp_valid;
  rd_rsp_t [NumPorts-1:0]        rsp;
  logic    [NumPorts-1:0]        rsp_ready;
  logic    [NumPorts-1:0]        ack_valid;
  wr_ack_t [NumPorts-1:0]        ack;
  logic    [NumPorts-1:0]        ack_ready;
  logic                          fill_req_valid;
  logic                          fill_req_ready;
  fill_req_t                     fill_req;
  logic                          fill_valid;
  fill_beat_t                    fill;
  logic                          wb_valid;
  logic                          wb_ready;
  wb_beat_t                      wb;
  logic                          wb_ack_valid;
  wb_ack_t                       wb_ack;
  part_tables_t                  tables;
  occ_evt_t                      occ_evt;
  err_evt_t                      err_evt;
  logic                          flush_done;
  logic                          walk_late;
  logic                          pass_start;
  logic [ERR_LOST_W-1:0]         err_lost;
  logic                          init_done;

  slc_slice #(
    .NUM_PORTS   (NumPorts),
    .SLICE_BITS  (SliceBits),
    .HAS_STAMP   (HasStamp)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .slice_index_i    ('0),
    .rd_req_valid_i   (rd_req_valid),
    .rd_req_i         (rd_req),
    .rd_credit_o      (rd_credit),
    .wr_valid_i       (wr_valid),
    .wr_i             (wr),
    .wr_credit_o      (wr_credit),
    .rd_rsp_valid_o   (rsp_valid),
    .rd_rsp_o         (rsp),
    .rd_rsp_ready_i   (rsp_ready),
    .wr_ack_valid_o   (ack_valid),
    .wr_ack_o         (ack),
    .wr_ack_ready_i   (ack_ready),
    .fill_req_valid_o (fill_req_valid),
    .fill_req_ready_i (fill_req_ready),
    .fill_req_o       (fill_req),
    .fill_valid_i     (fill_valid),
    .fill_i           (fill),
    .wb_valid_o       (wb_valid),
    .wb_ready_i       (wb_ready),
    .wb_o             (wb),
    .wb_ack_valid_i   (wb_ack_valid),
    .wb_ack_i         (wb_ack),
    .tables_i         (tables),
    .occ_evt_o        (occ_evt),
    .err_evt_o        (err_evt),
    .flush_i          ('0),
    .flush_done_o     (flush_done),
    .walk_cfg_i       ('0),
    .walk_late_o      (walk_late),
    .pass_start_o     (pass_start),
    .err_lost_o       (err_lost),
    .init_done_o      (init_done)
  );

  // STATE
  line_data_t  memory [line_addr_t];
  line_data_t  model [line_addr_t];       // latest committed value of every line
  bit          line_busy [line_addr_t];
  read_exp_t   reads [NumPorts][RB_SLOTS];
  bit          read_open [NumPorts][RB_SLOTS];
  line_addr_t  write_line [NumPorts][WR_SLOTS];
  bit          write_open [NumPorts][WR_SLOTS];
  fill_job_t   fill_jobs [$];
  ack_job_t    ack_jobs [$];
  line_data_t  wb_data [WBS];
  line_strb_t  wb_strb [WBS];
  line_addr_t  wb_line [WBS];
  int          rd_credits [NumPorts];
  int          wr_credits [NumPorts];
  int unsigned errors;
  int unsigned cycles;
  int unsigned fills;
  int unsigned writebacks;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned busy_percent;
  int unsigned mem_latency;
  int unsigned last_latency;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycles, what);
  endfunction

  // CLOCK AND WATCHDOG
  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycles++;
    if (cycles > WatchdogCycles) begin
      $display("RESULT: FAIL watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end


  // RESPONSE SOURCE ORDER
  // MSHR target beats and write-back forwards alternate when both wait. The
  // winner of the first tie after reset is left open.
  bit last_was_wb;
  bit source_seen;
  int source_ties;

  always @(posedge clk) begin
    if (!rst_n) begin
      source_seen <= 1'b0;
    end else if (dut.u_glue.u_rsp.other_go) begin
      if (dut.u_glue.u_rsp.mshr_ok && dut.u_glue.u_rsp.wb_ok) begin
        source_ties++;
        if (source_seen && dut.u_glue.u_rsp.wb_go == last_was_wb) begin
          fail("MSHR and write-back responses did not alternate");
        end
      end
      last_was_wb <= dut.u_glue.u_rsp.wb_go;
      source_seen <= 1'b1;
    end
  end

  always_comb begin
    tables = '0;
    for (int part = 0; part < PARTS; part++) tables.entry[part] = PART_ENTRY_RESET;
  end

  // ADDRESSES
  // Lines are made to hash to slice 0 by choosing their low bits.
  function automatic line_addr_t make_line(logic [SET_W-1:0] set, logic [MAX_TAG_W-1:0] tag);
    line_addr_t line;
    line = (line_addr_t'(tag) << (SliceBits + SET_W)) | (line_addr_t'(set) << SliceBits);
    line[SliceBits-1:0] = slice_hash(line, SliceBits);
    return line;
  endfunction

  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t value;
    for (int word = 0; word < 16; word++)
    value[word*32+:32] = {line[23:0], 8'(word)} ^ 32'h5A00_0000;
    return value;
  endfunction

  function automatic line_data_t memory_line(line_addr_t line);
    if (!memory.exists(line)) memory[line] = initial_line(line);
    return memory[line];
  endfunction

  function automatic line_data_t model_line(line_addr_t line);
    if (!model.exists(line)) model[line] = initial_line(line);
    return model[line];
  endfunction

  // MEMORY MODEL
  always @(negedge clk) begin
    if (!rst_n) begin
      fill_req_ready <= 1'b0;
      fill_valid     <= 1'b0;
      wb_ready       <= 1'b0;
      wb_ack_valid   <= 1'b0;
    end else begin
      fill_req_ready <= ($urandom_range(0, 99) >= busy_percent);
      wb_ready       <= ($urandom_range(0, 99) >= busy_percent);
    end
  end

  // Fill beats go out critical beat first, one line at a time.
  initial begin
    fill_valid = 1'b0;
    fill       = '0;
    forever begin
      @(negedge clk);
      fill_valid = 1'b0;
      if (fill_jobs.size() != 0 && fill_jobs[0].due <= cycles) begin
        fill_job_t job;
        line_data_t value;
        job   = fill_jobs.pop_front();
        value = memory_line(job.line);
        for (int index = 0; index < BEATS; index++) begin
          logic beat;
          if (index != 0) @(negedge clk);
          beat             = job.crit ^ index[0];
          fill_valid       = 1'b1;
          fill.mshr        = job.mshr;
          fill.beat        = beat;
          fill.last        = (index == BEATS - 1);
          fill.resp        = RESP_OKAY;
          fill.data        = value[beat*BEAT_W+:BEAT_W];
          fill.poison      = '0;
        end
        fills++;
      end
    end
  end

  initial begin
    wb_ack_valid = 1'b0;
    wb_ack       = '0;
    forever begin
      @(negedge clk);
      wb_ack_valid = 1'b0;
      if (ack_jobs.size() != 0 && ack_jobs[0].due <= cycles) begin
        ack_job_t job;
        job          = ack_jobs.pop_front();
        wb_ack_valid = 1'b1;
        wb_ack.wb    = job.wb;
        wb_ack.resp  = RESP_OKAY;
      end
    end
  end

  // SAMPLING
  always @(negedge clk) begin
    #1;
    if (rst_n) sample ();
  end

  task automatic sample ();
    if (fill_req_valid && fill_req_ready) begin
      fill_jobs.push_back('{fill_req.line, fill_req.crit_beat, fill_req.mshr,
                          cycles + mem_latency + $urandom_range(0, 10)});
    end

    if (wb_valid && wb_ready) begin
      line_data_t value;
      if (wb.poison != '0) fail("poison in a write-back");
      wb_line[wb.wb] = wb.line;
      for (int byte_index = 0; byte_index < BEAT_STRB_W; byte_index++) begin
        if (wb.strb[byte_index]) begin
          wb_data[wb.wb][wb.beat*BEAT_W+byte_index*8+:8] = wb.data[byte_index*8+:8];
        end
      end
      wb_strb[wb.wb][wb.beat*BEAT_STRB_W+:BEAT_STRB_W] = wb.strb;
      if (wb.last) begin
        value = memory_line(wb.line);
        for (int byte_index = 0; byte_index < 2 * BEAT_STRB_W; byte_index++) begin
          if (wb_strb[wb.wb][byte_index]) value[byte_index*8+:8] = wb_data[wb.wb][byte_index*8+:8];
        end
        memory[wb.line] = value;
        ack_jobs.push_back('{wb.wb, cycles + 10 + $urandom_range(0, 20)});
        writebacks++;
      end
    end

    for (int port = 0; port < NumPorts; port++) begin
      if (rd_credit[port]) rd_credits[port]++;
      if (wr_credit[port]) wr_credits[port]++;

      if (rsp_valid[port] && rsp_ready[port]) check_response(port, rsp[port]);

      if (ack_valid[port] && ack_ready[port]) begin
        if (!write_open[port][ack[port].slot]) begin
          fail($sformatf("ack for idle write slot %0d on port %0d", ack[port].slot, port));
        end else begin
          if (ack[port].resp != RESP_OKAY) fail("write ack not OKAY");
          if (ack[port].port != PORT_W'(port)) fail("write ack on the wrong port");
          write_open[port][ack[port].slot] = 0;
          line_busy.delete(write_line[port][ack[port].slot]);
          writes_done++;
        end
      end
    end

    if (err_evt.valid) fail($sformatf("error event kind %0d", err_evt.kind));
  endtask

  task automatic check_response(int port, rd_rsp_t beat);
    read_exp_t expected;
    logic first_beat;
    if (!read_open[port][beat.slot]) begin
      fail($sformatf("response for idle read slot %0d on port %0d", beat.slot, port));
      return;
    end
    expected   = reads[port][beat.slot];
    first_beat = (expected.mask == 2'b11) ? expected.crit : expected.mask[1];
    if (expected.beats_seen == 0 && beat.beat != first_beat) fail("critical beat not first");
    if (!expected.mask[beat.beat]) fail("beat not asked for");
    if (beat.port != PORT_W'(port)) fail("response on the wrong port");
    if (beat.resp != RESP_OKAY || beat.poison != '0)
      fail($sformatf("response code %0d", beat.resp));
    if (beat.data != expected.data[beat.beat*BEAT_W+:BEAT_W]) begin
      fail($sformatf(
           "read data port %0d line %h beat %0d: %h expected %h",
           port,
           expected.line,
           beat.beat,
           beat.data[63:0],
           expected.data[beat.beat*BEAT_W+:64]
           ));
    end
    if (expected.beats_seen == 0) last_latency = cycles - expected.sent;
    expected.beats_seen++;
    reads[port][beat.slot] = expected;
    if (beat.last != (expected.beats_seen == $countones(expected.mask))) fail("last flag");
    if (beat.last) begin
      read_open[port][beat.slot] = 0;
      line_busy.delete(expected.line);
      reads_done++;
    end
  endtask

  // REQUEST DRIVER
  task automatic idle_inputs();
    rd_req_valid = 1'b0;
    wr_valid     = 1'b0;
    for (int port = 0; port < NumPorts; port++) begin
      rsp_ready[port] = ($urandom_range(0, 99) >= busy_percent);
      ack_ready[port] = ($urandom_range(0, 99) >= busy_percent);
    end
  endtask

  task automatic send_read(int requester, line_addr_t line, logic [BEATS-1:0] mask, logic crit,
                           hint_e hint = HINT_NORMAL);
    int slot;
    int port;
    port = requester % NumPorts;
    while (rd_credits[port] == 0) begin
      @(negedge clk);
      idle_inputs();
    end
    slot = -1;
    while (slot < 0) begin
      for (int index = 0; index < RB_SLOTS; index++) begin
        if (!read_open[port][index] && slot < 0) slot = index;
      end
      if (slot < 0) begin
        @(negedge clk);
        idle_inputs();
      end
    end
    @(negedge clk);
    idle_inputs();
    rd_req           = '0;
    rd_req.line      = line;
    rd_req.beat_mask = mask;
    rd_req.crit_beat = crit;
    rd_req.hint      = hint;
    rd_req.port      = PORT_W'(port);
    rd_req.id        = S_ID_W'($urandom);
    rd_req.slot      = RB_SLOT_W'(slot);
    rd_req_valid     = 1'b1;
    rd_credits[port]--;
    read_open[port][slot] = 1;
    reads[port][slot]     = '{line, mask, crit, model_line(line), 0, cycles};
    line_busy[line]       = 1;
  endtask

  task automatic send_write(int requester, line_addr_t line, line_data_t data, line_strb_t strb,
                            hint_e hint = HINT_NORMAL);
    int slot;
    int port;
    logic [BEATS-1:0] mask;
    line_data_t value;
    wr_hdr_t header;
    int sent;
    port    = requester % NumPorts;
    mask[0] = |strb[BEAT_STRB_W-1:0];
    mask[1] = |strb[2*BEAT_STRB_W-1:BEAT_STRB_W];
    while (wr_credits[port] == 0) begin
      @(negedge clk);
      idle_inputs();
    end
    slot = -1;
    while (slot < 0) begin
      for (int index = 0; index < WR_SLOTS; index++) begin
        if (!write_open[port][index] && slot < 0) slot = index;
      end
      if (slot < 0) begin
        @(negedge clk);
        idle_inputs();
      end
    end
    header           = '0;
    header.line      = line;
    header.beat_mask = mask;
    header.hint      = hint;
    header.port      = PORT_W'(port);
    header.id        = S_ID_W'($urandom);
    header.slot      = WR_SLOT_W'(slot);
    wr_credits[port]--;
    write_open[port][slot] = 1;
    write_line[port][slot] = line;
    line_busy[line]        = 1;

    // the model takes the write now, as nothing else on the line is in flight
    value = model_line(line);
    for (int byte_index = 0; byte_index < 2 * BEAT_STRB_W; byte_index++) begin
      if (strb[byte_index]) value[byte_index*8+:8] = data[byte_index*8+:8];
    end
    model[line] = value;

    sent = 0;
    for (int beat = 0; beat < BEATS; beat++) begin
      if (mask[beat]) begin
        @(negedge clk);
        idle_inputs();
        sent++;
        wr_valid    = 1'b1;
        wr.hdr      = header;
        wr.beat     = beat[0];
        wr.last     = (sent == $countones(mask));
        wr.data     = data[beat*BEAT_W+:BEAT_W];
        wr.strb     = strb[beat*BEAT_STRB_W+:BEAT_STRB_W];
        wr.poison   = '0;
      end
    end
  endtask

  task automatic wait_line(line_addr_t line);
    while (line_busy.exists(
      line
    )) begin
      @(negedge clk);
      idle_inputs();
    end
  endtask

  task automatic wait_all();
    int quiet;
    quiet = 0;
    while (quiet < 50) begin
      @(negedge clk);
      idle_inputs();
      if (line_busy.size() == 0 && fill_jobs.size() == 0 && ack_jobs.size() == 0) quiet++;
      else quiet = 0;
    end
  endtask

  function automatic line_data_t random_line_data();
    line_data_t value;
    for (int word = 0; word < 16; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic line_strb_t random_strobes();
    line_strb_t strb;
    case ($urandom_range(
      0, 3
    ))
      0: strb = '1;
      1: strb = {$urandom, $urandom};
      2: strb = line_strb_t'({$urandom}) << (32 * $urandom_range(0, 1));
      default: strb = line_strb_t'(1) << $urandom_range(0, 63);
    endcase
    if (strb == '0) strb = 1;
    return strb;
  endfunction

  // STIMULUS
  initial begin
    int unsigned seed;
    int unsigned ops;
    int unsigned fills_before;
    line_addr_t line_a;
    line_addr_t line_b;
    line_addr_t line_c;
    line_addr_t pool [$];

    errors       = 0;
    cycles       = 0;
    fills        = 0;
    writebacks   = 0;
    reads_done   = 0;
    writes_done  = 0;
    busy_percent = 0;
    mem_latency  = 30;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops)) ops = 1500;
    void'($urandom(seed));
    for (int port = 0; port < NumPorts; port++) begin
      rd_credits[port] = RD_CREDITS;
      wr_credits[port] = WR_CREDITS;
      for (int slot = 0; slot < RB_SLOTS; slot++) read_open[port][slot] = 0;
      for (int slot = 0; slot < WR_SLOTS; slot++) write_open[port][slot] = 0;
    end

    rst_n = 1'b0;
    idle_inputs();
    rd_req = '0;
    wr     = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    while (!init_done) begin
      @(negedge clk);
      idle_inputs();
    end
    $display("init done after %0d cycles", cycles);

    line_a = make_line(10'd37, 23'h1234);
    line_b = make_line(10'd38, 23'h0777);
    line_c = make_line(10'd39, 23'h0042);

    // read miss, fill and install, then a hit
    send_read(0, line_a, 2'b11, 1'b1);
    wait_line(line_a);
    fills_before = fills;
    send_read(1, line_a, 2'b11, 1'b0);
    wait_line(line_a);
    send_read(2, line_a, 2'b10, 1'b1);
    wait_line(line_a);
    $display("unloaded read hit: first beat %0d cycles after the request", last_latency);
    if (last_latency > HitCycles) fail($sformatf("read hit took %0d cycles", last_latency));
    if (fills != fills_before) fail("second read of a line went to memory");
    if (fills != 1) fail($sformatf("%0d fills for one line", fills));

    // full-line write hit, partial write hit, then reads
    send_write(0, line_a, random_line_data(), '1);
    wait_line(line_a);
    send_read(3, line_a, 2'b11, 1'b0);
    wait_line(line_a);
    send_write(1, line_a, random_line_data(), line_strb_t'(64'h00F0_0000_0000_0F01));
    wait_line(line_a);
    send_read(0, line_a, 2'b11, 1'b1);
    wait_line(line_a);

    // partial write miss: fetch and merge, then read
    send_write(2, line_b, random_line_data(), line_strb_t'(64'h0000_0FF0_0000_0000));
    wait_line(line_b);
    send_read(1, line_b, 2'b11, 1'b0);
    wait_line(line_b);

    // no-allocate write miss goes around the cache
    send_write(3, line_c, random_line_data(), line_strb_t'(64'h0000_0000_00FF_0000), HINT_NOALLOC);
    wait_line(line_c);
    send_read(2, line_c, 2'b01, 1'b0);
    wait_line(line_c);
    wait_all();
    $display("directed part: %0d reads, %0d writes, %0d fills, %0d write-backs, %0d errors",
             reads_done, writes_done, fills, writebacks, errors);

    // Random traffic over 40 lines in two sets, so dirty lines are evicted and fetched again.
    for (int index = 0; index < 20; index++) begin
      pool.push_back(make_line(10'd100, MAX_TAG_W'(index + 1)));
      pool.push_back(make_line(10'd613, MAX_TAG_W'(index + 1)));
    end
    for (int index = 0; index < ops; index++) begin
      line_addr_t line;
      int port;
      int choice;
      if (index % 300 == 0) busy_percent = $urandom_range(0, 2) * 20;
      line   = pool[$urandom_range(0, pool.size() - 1)];
      port   = $urandom_range(0, NumPorts - 1);
      choice = $urandom_range(0, 99);
      while (line_busy.exists(
        line
      )) begin
        @(negedge clk);
        idle_inputs();
      end
      if (choice < 55) begin
        logic [BEATS-1:0] mask;
        mask = BEATS'($urandom_range(1, 3));
        send_read(port, line, mask, 1'($urandom), ($urandom_range(0, 9
                  ) == 0) ? HINT_NOALLOC : HINT_NORMAL);
      end else if (choice < 90) begin
        send_write(port, line, random_line_data(), random_strobes());
      end else if (choice < 95) begin
        send_write(port, line, random_line_data(), '1, HINT_STASH);
      end else begin
        send_write(port, line, random_line_data(), random_strobes(), HINT_NOALLOC);
      end
    end
    busy_percent = 0;
    wait_all();

    $display("%0d reads, %0d writes, %0d fills, %0d write-backs, %0d cycles, %0d errors",
             reads_done, writes_done, fills, writebacks, cycles, errors);
    for (int port = 0; port < NumPorts; port++) begin
      if (rd_credits[port] != RD_CREDITS)
        fail($sformatf("port %0d read credits %0d", port, rd_credits[port]));
      if (wr_credits[port] != WR_CREDITS)
        fail($sformatf("port %0d write credits %0d", port, wr_credits[port]));
    end
    if (writebacks == 0) fail("no write-back was seen");
    $display("%0d ties between MSHR and write-back responses", source_ties);
    if (source_ties < 2) fail("MSHR and write-back responses never waited together");
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
