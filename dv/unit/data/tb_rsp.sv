// Per-port response queues under random hit beats, MSHR and write-back beats and pops.
module tb_rsp;
  import slc_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam int unsigned NumPorts = 2;
`else
  localparam int unsigned NumPorts = 4;
`endif
  localparam int unsigned Depth = 8;
  localparam int unsigned Spare = 1;
  localparam int unsigned Sources = 3;  // hit beats, MSHR beats, write-back beats
  localparam int unsigned Pipe = 5;  // cycles from a credit taken to the hit beat
  localparam int unsigned WatchdogCycles = 200_000;

  // DUT SIGNALS
  logic                          clk;
  logic                          rst_n;
  logic    [NumPorts-1:0]        data_credit;
  logic                          data_valid;
  rd_rsp_t                       data_rsp;
  logic                          data_hold;
  logic                          mshr_valid;
  logic                          mshr_ready;
  rd_rsp_t                       mshr_rsp;
  logic                          wb_valid;
  logic                          wb_ready;
  rd_rsp_t                       wb_rsp;
  logic    [NumPorts-1:0]        rd_rsp_valid;
  rd_rsp_t [NumPorts-1:0]        rd_rsp;
  logic    [NumPorts-1:0]        rd_rsp_ready;

  slc_slice_rsp #(
    .NUM_PORTS (NumPorts),
    .DEPTH     (Depth),
    .SPARE     (Spare)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .data_credit_o  (data_credit),
    .data_valid_i   (data_valid),
    .data_rsp_i     (data_rsp),
    .data_hold_o    (data_hold),
    .mshr_valid_i   (mshr_valid),
    .mshr_ready_o   (mshr_ready),
    .mshr_rsp_i     (mshr_rsp),
    .wb_valid_i     (wb_valid),
    .wb_ready_o     (wb_ready),
    .wb_rsp_i       (wb_rsp),
    .rd_rsp_valid_o (rd_rsp_valid),
    .rd_rsp_o       (rd_rsp),
    .rd_rsp_ready_i (rd_rsp_ready)
  );

  // STATE
  int unsigned errors;
  int unsigned cycles;
  int unsigned credits [NumPorts];          // held by the data unit model
  int unsigned sent [Sources][NumPorts];    // beats sent by each source to each port
  int unsigned got [Sources][NumPorts];     // beats popped
  int unsigned pipe_port [Pipe];            // hit beats in flight, port + 1 or zero
  int unsigned hit_percent;
  int unsigned other_percent;
  int unsigned pop_percent;
  int unsigned skipped;                     // hit beats left out on a free cycle request
  int unsigned mshr_landed;
  int unsigned wb_full;                     // cycles with both write-back landings taken
  int unsigned wb_streamed;                 // write-back beats taken while one leaves
  int unsigned both_landed;
  int unsigned landing_left;
  int unsigned spare_empty;
  int unsigned data_blocked;                // cycles a hit beat was due but had no credit
  bit          stop;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) $display("ERROR cycle %0d: %s", cycles, what);
  endfunction

  // Beats carry their source, port and number in the data word.
  function automatic rd_rsp_t beat_of(int source, int port, int number);
    rd_rsp_t beat;
    beat        = '0;
    beat.port   = PORT_W'(port);
    beat.slot   = RB_SLOT_W'(number);
    beat.beat   = 1'(number);
    beat.last   = 1'(number >> 1);
    beat.resp   = axi_resp_e'(source);
    beat.data   = BEAT_W'({8{32'(number)}});
    beat.data[BEAT_W-1-:8] = 8'(source);
    beat.poison = 4'(number);
    return beat;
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

  // SOURCES AND POPS
  // The data unit model takes a credit when it starts a hit beat and sends the beat five
  // cycles later. The MSHR and write-back models hold a beat until it is taken.
  int unsigned mshr_port;
  int unsigned wb_port;
  bit          mshr_taken;
  bit          wb_taken;

  always @(negedge clk) begin
    if (!rst_n) begin
      data_valid   <= 1'b0;
      data_rsp     <= '0;
      mshr_valid   <= 1'b0;
      mshr_rsp     <= '0;
      wb_valid     <= 1'b0;
      wb_rsp       <= '0;
      rd_rsp_ready <= '0;
      foreach (credits[port]) credits[port] = 0;
      foreach (pipe_port[stage]) pipe_port[stage] = 0;
    end else begin
      int unsigned start;
      // hit beats
      if (pipe_port[Pipe-1] != 0) begin
        int port;
        port = pipe_port[Pipe-1] - 1;
        data_valid <= 1'b1;
        data_rsp   <= beat_of(0, port, sent[0][port]);
        sent[0][port]++;
      end else begin
        data_valid <= 1'b0;
      end
      for (int stage = Pipe - 1; stage > 0; stage--) pipe_port[stage] = pipe_port[stage-1];
      start = 0;
      if (!stop && $urandom_range(0, 99) < hit_percent) begin
        int port;
        port = $urandom_range(0, NumPorts - 1);
        if (credits[port] == 0) begin
          data_blocked++;
        end else if (data_hold) begin
          skipped++;
        end else begin
          credits[port]--;
          start = port + 1;
        end
      end
      pipe_port[0] = start;
      for (int port = 0; port < NumPorts; port++) begin
        if (data_credit[port]) credits[port]++;
        if (credits[port] > Depth - Spare)
          fail($sformatf("port %0d has %0d credits", port, credits[port]));
      end

      // MSHR and write-back beats, held until taken
      if (mshr_valid && mshr_taken) begin
        sent[1][mshr_port]++;
        mshr_valid <= 1'b0;
      end
      if ((!mshr_valid || mshr_taken) && !stop && $urandom_range(0, 99) < other_percent) begin
        mshr_port = $urandom_range(0, NumPorts - 1);
        mshr_valid <= 1'b1;
        mshr_rsp   <= beat_of(1, mshr_port, sent[1][mshr_port]);
      end
      if (wb_valid && wb_taken) begin
        sent[2][wb_port]++;
        wb_valid <= 1'b0;
      end
      if ((!wb_valid || wb_taken) && !stop && $urandom_range(0, 99) < other_percent) begin
        wb_port = $urandom_range(0, NumPorts - 1);
        wb_valid <= 1'b1;
        wb_rsp   <= beat_of(2, wb_port, sent[2][wb_port]);
      end

      for (int port = 0; port < NumPorts; port++) begin
        rd_rsp_ready[port] <= ($urandom_range(0, 99) < pop_percent);
      end
    end
  end

  // CHECKS
  always @(posedge clk) begin
    if (rst_n) begin
      mshr_taken = mshr_valid && mshr_ready;
      wb_taken   = wb_valid && wb_ready;
      if (dut.mshr_land_valid_q && dut.wb_valid) both_landed++;
      if (mshr_taken && !dut.mshr_go) mshr_landed++;
      if (dut.wb_count_q == 2) wb_full++;
      if (wb_taken && dut.wb_go) wb_streamed++;
      if ((dut.mshr_land_valid_q && dut.mshr_go) || (dut.wb_valid && dut.wb_go)) landing_left++;
      for (int port = 0; port < NumPorts; port++) begin
        if (dut.spare_q[port] == 0) spare_empty++;
        if (rd_rsp_valid[port] && rd_rsp_ready[port]) begin
          int source;
          rd_rsp_t expected;
          source = int'(rd_rsp[port].resp);
          if (source >= Sources || rd_rsp[port].port != PORT_W'(port)) begin
            fail($sformatf(
                 "port %0d: beat of source %0d for port %0d", port, source, rd_rsp[port].port));
          end else begin
            expected = beat_of(source, port, got[source][port]);
            if (rd_rsp[port] != expected) begin
              fail($sformatf(
                   "port %0d: beat %0d of source %0d out of order or changed",
                   port,
                   got[source][port],
                   source
                   ));
            end
            got[source][port]++;
          end
        end
      end
    end else begin
      mshr_taken = 1'b0;
      wb_taken   = 1'b0;
    end
  end

  // STIMULUS
  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycles = 0;
    stop   = 1'b0;
    foreach (sent[source, port]) begin
      sent[source][port] = 0;
      got[source][port]  = 0;
    end
    skipped       = 0;
    mshr_landed   = 0;
    wb_full       = 0;
    wb_streamed   = 0;
    both_landed   = 0;
    landing_left  = 0;
    spare_empty   = 0;
    data_blocked  = 0;
    mshr_taken    = 1'b0;
    wb_taken      = 1'b0;
    mshr_port     = 0;
    wb_port       = 0;
    hit_percent   = 0;
    other_percent = 0;
    pop_percent   = 100;
    rst_n         = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (Depth + 4) @(negedge clk);
    foreach (credits[port]) begin
      if (credits[port] != Depth - Spare)
        fail($sformatf("port %0d starts with %0d credits", port, credits[port]));
    end

    // Phases of load on the three sources and on the pops
    for (int phase = 0; phase < 60; phase++) begin
      hit_percent   = $urandom_range(0, 4) * 25;
      other_percent = $urandom_range(0, 4) * 25;
      pop_percent   = 10 + $urandom_range(0, 9) * 10;
      repeat (1000) @(negedge clk);
    end

    // drain
    stop          = 1'b1;
    pop_percent   = 100;
    repeat (200) @(negedge clk);
    for (int source = 0; source < Sources; source++) begin
      for (int port = 0; port < NumPorts; port++) begin
        if (sent[source][port] != got[source][port] || (mshr_valid || wb_valid)) begin
          fail($sformatf(
               "source %0d port %0d: %0d sent, %0d popped",
               source,
               port,
               sent[source][port],
               got[source][port]
               ));
        end
      end
    end
    foreach (credits[port]) begin
      if (credits[port] != Depth - Spare)
        fail($sformatf("port %0d ends with %0d credits", port, credits[port]));
    end
    for (int source = 0; source < Sources; source++) begin
      int unsigned total;
      total = 0;
      for (int port = 0; port < NumPorts; port++) total += got[source][port];
      $display("source %0d: %0d beats", source, total);
    end
    $display("%0d hit beats left out on a request, %0d cycles without a credit", skipped,
             data_blocked);
    $display(
      "landed: %0d MSHR, %0d cycles both, %0d left a landing; %0d port cycles without a spare",
      mshr_landed, both_landed, landing_left, spare_empty);
    $display("write-back landings: %0d cycles full, %0d beats taken while one left", wb_full,
             wb_streamed);
    if (mshr_landed == 0) fail("no MSHR beat landed");
    if (wb_full == 0) fail("the write-back landings never filled");
    if (wb_streamed == 0) fail("no write-back beat taken while one left");
    if (both_landed == 0) fail("both landings never full together");
    if (landing_left == 0) fail("no beat left a landing");
    if (skipped == 0) fail("no free cycle request met a hit beat");
    if (spare_empty == 0) fail("no spare entry was ever taken");
    if (data_blocked == 0) fail("the hit beats never ran out of credits");
    $display("%0d cycles, %0d errors", cycles, errors);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
