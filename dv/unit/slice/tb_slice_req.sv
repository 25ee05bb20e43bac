// Request intake alone: random reads and line writes against per-port queues of expected requests.
module tb_slice_req;
  import slc_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam int unsigned NumPorts = 2;
`else
  localparam int unsigned NumPorts = 4;
`endif
  localparam int unsigned WdbLines = NumPorts * WR_CREDITS;
  localparam int unsigned WatchdogCycles = 400_000;

  typedef struct {
    wr_hdr_t           hdr;
    logic              full_line;
    logic [BEAT_W-1:0] data [BEATS];
  } write_exp_t;

  typedef struct {
    logic [WDB_W-1:0] slot;
    int unsigned      due;
  } release_job_t;

  // DUT SIGNALS
  logic                  clk;
  logic                  rst_n;
  logic                  rd_req_valid;
  rd_req_t               rd_req;
  logic [NumPorts-1:0]   rd_credit;
  logic                  wr_valid;
  wr_beat_t              wr;
  logic                  wdb_we;
  logic [WDB_W-1:0]      wdb_slot;
  logic                  wdb_beat;
  beat_t                 wdb_data;
  logic                  release_valid;
  logic [WDB_W-1:0]      release_slot;
  logic                  req_valid;
  logic                  req_ready;
  req_t                  req;
  req_fields_t           fields;

  slc_slice_req #(
    .NUM_PORTS(NumPorts)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .rd_req_valid_i  (rd_req_valid),
    .rd_req_i        (rd_req),
    .rd_credit_o     (rd_credit),
    .wr_valid_i      (wr_valid),
    .wr_i            (wr),
    .wdb_we_o        (wdb_we),
    .wdb_slot_o      (wdb_slot),
    .wdb_beat_o      (wdb_beat),
    .wdb_o           (wdb_data),
    .release_valid_i (release_valid),
    .release_slot_i  (release_slot),
    .req_valid_o     (req_valid),
    .req_ready_i     (req_ready),
    .req_o           (req),
    .fields_o        (fields)
  );

  // STATE
  rd_req_t           read_queue [NumPorts][$];
  write_exp_t        write_queue [NumPorts][$];
  logic [BEAT_W-1:0] buffer [WdbLines][BEATS];
  bit                slot_busy [WdbLines];
  logic [PORT_W-1:0] slot_port [WdbLines];
  release_job_t      release_jobs [$];
  int                rd_credits [NumPorts];
  int                wr_credits [NumPorts];
  int unsigned       errors;
  int unsigned       cycles;
  int unsigned       reads_done;
  int unsigned       writes_done;
  int unsigned       stalls;
  int unsigned       ready_percent;
  int unsigned       ops;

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

  // TAG PIPELINE STAND-IN
  always @(negedge clk) begin
    if (!rst_n) req_ready <= 1'b0;
    else req_ready <= ($urandom_range(0, 99) < ready_percent);
  end

  // Buffer lines are released a few cycles after their write was taken, one per cycle.
  always @(negedge clk) begin
    release_valid <= 1'b0;
    if (rst_n && release_jobs.size() != 0 && release_jobs[0].due <= cycles) begin
      release_job_t job;
      job = release_jobs.pop_front();
      release_valid <= 1'b1;
      release_slot  <= job.slot;
    end
  end

  // SAMPLING
  always @(negedge clk) begin
    #1;
    if (rst_n) sample ();
  end

  // The buffer is written a cycle after the beat arrives.
  logic     last_wr_valid = 1'b0;
  wr_beat_t last_wr;

  task automatic sample ();
    if (wdb_we) begin
      if (!last_wr_valid) fail("buffer write without a write beat");
      if (wdb_data.data != last_wr.data) fail("buffer write data differs from the beat");
      if (wdb_beat != last_wr.beat) fail("buffer write beat differs from the beat");
    end
    if (last_wr_valid && !wdb_we) fail("write beat not written into the buffer");

    if (wdb_we && (last_wr.beat == 1'b0 || last_wr.hdr.beat_mask == 2'b10)) begin
      if (slot_busy[wdb_slot]) fail($sformatf("buffer line %0d allocated while in use", wdb_slot));
      slot_busy[wdb_slot] = 1'b1;
      slot_port[wdb_slot] = last_wr.hdr.port;
    end
    if (wdb_we) buffer[wdb_slot][wdb_beat] = wdb_data.data;
    last_wr_valid = wr_valid;
    last_wr       = wr;

    if (release_valid) begin
      slot_busy[release_slot] = 1'b0;
      wr_credits[slot_port[release_slot]]++;
    end

    for (int port = 0; port < NumPorts; port++) begin
      if (rd_credit[port]) rd_credits[port]++;
    end

    if (req_valid && !req_ready) stalls++;
    if (req_valid && req_ready) check_request(req, fields);
  endtask

  task automatic check_request(req_t got, req_fields_t f);
    int port;
    int wdb;
    port = int'(f.port);
    wdb = int'(got.slot[WDB_W-1:0]);
    if (got.noalloc != (f.hint == HINT_NOALLOC)) fail("no-allocate flag differs from the hint");
    if (port >= NumPorts) begin
      fail($sformatf("request for port %0d", port));
      return;
    end
    if (got.write) begin
      write_exp_t exp;
      if (write_queue[port].size() == 0) begin
        fail($sformatf("write on port %0d with none queued", port));
        return;
      end
      exp = write_queue[port].pop_front();
      if (got.line != exp.hdr.line || f.beat_mask != exp.hdr.beat_mask || got.part != exp.hdr.part ||
          f.hint != exp.hdr.hint || got.excl != exp.hdr.excl || f.id != exp.hdr.id ||
          f.wr_slot != exp.hdr.slot || got.full_line != exp.full_line) begin
        fail($sformatf(
             "write on port %0d: got line %h mask %b full %b id %0d, expected line %h mask %b full %b id %0d",
             port,
             got.line,
             f.beat_mask,
             got.full_line,
             f.id,
             exp.hdr.line,
             exp.hdr.beat_mask,
             exp.full_line,
             exp.hdr.id
             ));
      end
      if (got.slot[SLOT_W-1]) fail("write names a read slot");
      if (!slot_busy[wdb]) fail($sformatf("write names free buffer line %0d", wdb));
      for (int beat = 0; beat < BEATS; beat++) begin
        if (exp.hdr.beat_mask[beat] && buffer[wdb][beat] != exp.data[beat]) begin
          fail($sformatf(
               "write on port %0d: buffer line %0d beat %0d holds other data", port, wdb, beat));
        end
      end
      release_jobs.push_back('{WDB_W'(wdb), cycles + $urandom_range(1, 12)});
      writes_done++;
    end else begin
      rd_req_t exp;
      if (read_queue[port].size() == 0) begin
        fail($sformatf("read on port %0d with none queued", port));
        return;
      end
      exp = read_queue[port].pop_front();
      if (got.line != exp.line || f.beat_mask != exp.beat_mask || f.crit_beat != exp.crit_beat ||
          got.part != exp.part || f.hint != exp.hint || got.excl != exp.excl || f.id != exp.id ||
          f.rb_slot != exp.slot) begin
        fail($sformatf(
             "read on port %0d: got line %h id %0d slot %0d, expected line %h id %0d slot %0d",
             port,
             got.line,
             f.id,
             f.rb_slot,
             exp.line,
             exp.id,
             exp.slot
             ));
      end
      reads_done++;
    end
  endtask

  // CROSSBAR STAND-IN
  function automatic rd_req_t random_read(int port);
    rd_req_t read;
    read           = rd_req_t'($bits(rd_req_t)'({$urandom, $urandom}));
    read.beat_mask = BEATS'($urandom_range(1, 3));
    read.hint      = hint_e'($urandom_range(0, 2));
    read.port      = PORT_W'(port);
    return read;
  endfunction

  always @(negedge clk) begin
    rd_req_valid <= 1'b0;
    if (rst_n && ops != 0 && $urandom_range(0, 99) < 60) begin
      int port;
      port = $urandom_range(0, NumPorts - 1);
      if (rd_credits[port] > 0) begin
        rd_req_t read;
        read = random_read(port);
        rd_credits[port]--;
        read_queue[port].push_back(read);
        rd_req_valid <= 1'b1;
        rd_req       <= read;
        ops--;
      end
    end
  end

  // Beats of one line op go back to back, so the write channel is driven by one task.
  task automatic send_write(int port);
    write_exp_t exp;
    logic [BEAT_STRB_W-1:0] strb [BEATS];
    logic full;
    exp.hdr           = wr_hdr_t'($bits(wr_hdr_t)'({$urandom, $urandom}));
    exp.hdr.beat_mask = BEATS'($urandom_range(1, 3));
    exp.hdr.hint      = hint_e'($urandom_range(0, 2));
    exp.hdr.port      = PORT_W'(port);
    full = (exp.hdr.beat_mask == '1);
    for (int beat = 0; beat < BEATS; beat++) begin
      for (int word = 0; word < BEAT_W / 32; word++) exp.data[beat][word*32+:32] = $urandom;
      strb[beat] = ($urandom_range(0, 1) == 0) ? '1 : BEAT_STRB_W'($urandom);
      if (exp.hdr.beat_mask[beat] && strb[beat] != '1) full = 1'b0;
    end
    exp.full_line = full;
    wr_credits[port]--;
    write_queue[port].push_back(exp);
    for (int beat = 0; beat < BEATS; beat++) begin
      if (!exp.hdr.beat_mask[beat]) continue;
      wr_valid    = 1'b1;
      wr.hdr      = exp.hdr;
      wr.beat     = 1'(beat);
      wr.last     = (beat == BEATS - 1) || !exp.hdr.beat_mask[BEATS-1];
      wr.data     = exp.data[beat];
      wr.strb     = strb[beat];
      wr.poison   = WORDS_PER_BEAT'($urandom);
      @(negedge clk);
    end
    wr_valid = 1'b0;
  endtask

  initial begin
    int unsigned write_ops;
    wr_valid = 1'b0;
    wr       = '0;
    @(posedge rst_n);
    if (!$value$plusargs("ops=%d", write_ops)) write_ops = 4000;
    @(negedge clk);
    while (write_ops != 0) begin
      int port;
      port = $urandom_range(0, NumPorts - 1);
      if (wr_credits[port] > 0 && $urandom_range(0, 99) < 50) begin
        send_write(port);
        write_ops--;
      end else begin
        @(negedge clk);
      end
    end
  end

  // MAIN
  initial begin
    int unsigned total;
    rst_n         = 1'b0;
    rd_req_valid  = 1'b0;
    rd_req        = '0;
    release_valid = 1'b0;
    release_slot  = '0;
    ready_percent = 100;
    if (!$value$plusargs("ops=%d", total)) total = 4000;
    for (int port = 0; port < NumPorts; port++) begin
      rd_credits[port] = RD_CREDITS;
      wr_credits[port] = WR_CREDITS;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    ops   = total;

    // Phases of light and heavy back-pressure from the tag pipeline
    while (ops != 0 || reads_done + writes_done < 2 * total) begin
      ready_percent = 10 + 30 * $urandom_range(0, 3);
      repeat (200) @(negedge clk);
    end
    ready_percent = 100;
    repeat (50) @(negedge clk);

    $display("%0d reads, %0d writes, %0d stalled cycles, %0d cycles, %0d errors", reads_done,
             writes_done, stalls, cycles, errors);
    for (int port = 0; port < NumPorts; port++) begin
      if (read_queue[port].size() != 0) fail($sformatf("port %0d has reads left", port));
      if (write_queue[port].size() != 0) fail($sformatf("port %0d has writes left", port));
      if (rd_credits[port] != RD_CREDITS)
        fail($sformatf("port %0d read credits %0d", port, rd_credits[port]));
      if (wr_credits[port] != WR_CREDITS)
        fail($sformatf("port %0d write credits %0d", port, wr_credits[port]));
    end
    if (stalls == 0) fail("the tag pipeline never stalled a request");
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
