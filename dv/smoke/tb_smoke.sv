// Top-level smoke testbench: directed traffic, a short random mix and the read-hit latency.

module tb_smoke;
  import slc_pkg::*;
  import smoke_pkg::*;

  localparam int unsigned MEM_LATENCY = 20;
  localparam addr_t SHARED_BASE = 40'h00_4000_0000;  // read-only for everyone
  localparam addr_t PRIVATE_BASE = 40'h00_8000_0000;
  localparam addr_t ALIAS_BASE = 40'h01_0000_0000;
  localparam int unsigned SET_STRIDE = 6 + KBITS + SET_W;  // log2 of the stride that keeps the set

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = ~clk;

  always @(posedge clk) cycle++;

  // REQUEST PORTS
  logic [NPORTS-1:0]                s_awvalid;
  logic [NPORTS-1:0]                s_awready;
  logic [NPORTS-1:0][S_ID_W-1:0]    s_awid;
  logic [NPORTS-1:0][PA_W-1:0]      s_awaddr;
  logic [NPORTS-1:0][AXLEN_W-1:0]   s_awlen;
  logic [NPORTS-1:0][AXSIZE_W-1:0]  s_awsize;
  logic [NPORTS-1:0][1:0]           s_awburst;
  logic [NPORTS-1:0][AXUSER_W-1:0]  s_awuser;
  logic [NPORTS-1:0]                s_wvalid;
  logic [NPORTS-1:0]                s_wready;
  logic [NPORTS-1:0][DATA_W-1:0]    s_wdata;
  logic [NPORTS-1:0][BUS_BYTES-1:0] s_wstrb;
  logic [NPORTS-1:0]                s_wlast;
  logic [NPORTS-1:0][LANES-1:0]     s_wuser;
  logic [NPORTS-1:0]                s_bvalid;
  logic [NPORTS-1:0]                s_bready;
  logic [NPORTS-1:0][S_ID_W-1:0]    s_bid;
  logic [NPORTS-1:0][1:0]           s_bresp;
  logic [NPORTS-1:0]                s_arvalid;
  logic [NPORTS-1:0]                s_arready;
  logic [NPORTS-1:0][S_ID_W-1:0]    s_arid;
  logic [NPORTS-1:0][PA_W-1:0]      s_araddr;
  logic [NPORTS-1:0][AXLEN_W-1:0]   s_arlen;
  logic [NPORTS-1:0][AXSIZE_W-1:0]  s_arsize;
  logic [NPORTS-1:0][1:0]           s_arburst;
  logic [NPORTS-1:0][AXUSER_W-1:0]  s_aruser;
  logic [NPORTS-1:0]                s_rvalid;
  logic [NPORTS-1:0]                s_rready;
  logic [NPORTS-1:0][S_ID_W-1:0]    s_rid;
  logic [NPORTS-1:0][DATA_W-1:0]    s_rdata;
  logic [NPORTS-1:0][1:0]           s_rresp;
  logic [NPORTS-1:0]                s_rlast;
  logic [NPORTS-1:0][LANES-1:0]     s_ruser;

  // MEMORY PORTS
  logic [NMEM-1:0]                  m_awvalid;
  logic [NMEM-1:0]                  m_awready;
  logic [NMEM-1:0][M_ID_W-1:0]      m_awid;
  logic [NMEM-1:0][PA_W-1:0]        m_awaddr;
  logic [NMEM-1:0][AXLEN_W-1:0]     m_awlen;
  logic [NMEM-1:0][AXSIZE_W-1:0]    m_awsize;
  logic [NMEM-1:0][1:0]             m_awburst;
  logic [NMEM-1:0]                  m_wvalid;
  logic [NMEM-1:0]                  m_wready;
  logic [NMEM-1:0][DATA_W-1:0]      m_wdata;
  logic [NMEM-1:0][BUS_BYTES-1:0]   m_wstrb;
  logic [NMEM-1:0]                  m_wlast;
  logic [NMEM-1:0][LANES-1:0]       m_wuser;
  logic [NMEM-1:0]                  m_bvalid;
  logic [NMEM-1:0]                  m_bready;
  logic [NMEM-1:0][M_ID_W-1:0]      m_bid;
  logic [NMEM-1:0][1:0]             m_bresp;
  logic [NMEM-1:0]                  m_arvalid;
  logic [NMEM-1:0]                  m_arready;
  logic [NMEM-1:0][M_ID_W-1:0]      m_arid;
  logic [NMEM-1:0][PA_W-1:0]        m_araddr;
  logic [NMEM-1:0][AXLEN_W-1:0]     m_arlen;
  logic [NMEM-1:0][AXSIZE_W-1:0]    m_arsize;
  logic [NMEM-1:0][1:0]             m_arburst;
  logic [NMEM-1:0]                  m_rvalid;
  logic [NMEM-1:0]                  m_rready;
  logic [NMEM-1:0][M_ID_W-1:0]      m_rid;
  logic [NMEM-1:0][DATA_W-1:0]      m_rdata;
  logic [NMEM-1:0][1:0]             m_rresp;
  logic [NMEM-1:0]                  m_rlast;
  logic [NMEM-1:0][LANES-1:0]       m_ruser;

  logic [APB_DATA_W-1:0]            apb_prdata;
  logic                             apb_pready;
  logic                             apb_pslverr;
  logic                             irq;
  trace_t [NSLICES-1:0]             trace;

  // DESIGN
  slc_top #(
    .VARIANT (VARIANT)
  ) u_dut (
    .clk_i         (clk),
    .rst_ni        (rst_n),
    .s_awvalid_i   (s_awvalid),
    .s_awready_o   (s_awready),
    .s_awid_i      (s_awid),
    .s_awaddr_i    (s_awaddr),
    .s_awlen_i     (s_awlen),
    .s_awsize_i    (s_awsize),
    .s_awburst_i   (s_awburst),
    .s_awlock_i    ('0),
    .s_awcache_i   ('0),
    .s_awprot_i    ('0),
    .s_awqos_i     ('0),
    .s_awregion_i  ('0),
    .s_awuser_i    (s_awuser),
    .s_wvalid_i    (s_wvalid),
    .s_wready_o    (s_wready),
    .s_wdata_i     (s_wdata),
    .s_wstrb_i     (s_wstrb),
    .s_wlast_i     (s_wlast),
    .s_wuser_i     (s_wuser),
    .s_bvalid_o    (s_bvalid),
    .s_bready_i    (s_bready),
    .s_bid_o       (s_bid),
    .s_bresp_o     (s_bresp),
    .s_arvalid_i   (s_arvalid),
    .s_arready_o   (s_arready),
    .s_arid_i      (s_arid),
    .s_araddr_i    (s_araddr),
    .s_arlen_i     (s_arlen),
    .s_arsize_i    (s_arsize),
    .s_arburst_i   (s_arburst),
    .s_arlock_i    ('0),
    .s_arcache_i   ('0),
    .s_arprot_i    ('0),
    .s_arqos_i     ('0),
    .s_arregion_i  ('0),
    .s_aruser_i    (s_aruser),
    .s_rvalid_o    (s_rvalid),
    .s_rready_i    (s_rready),
    .s_rid_o       (s_rid),
    .s_rdata_o     (s_rdata),
    .s_rresp_o     (s_rresp),
    .s_rlast_o     (s_rlast),
    .s_ruser_o     (s_ruser),
    .m_awvalid_o   (m_awvalid),
    .m_awready_i   (m_awready),
    .m_awid_o      (m_awid),
    .m_awaddr_o    (m_awaddr),
    .m_awlen_o     (m_awlen),
    .m_awsize_o    (m_awsize),
    .m_awburst_o   (m_awburst),
    .m_wvalid_o    (m_wvalid),
    .m_wready_i    (m_wready),
    .m_wdata_o     (m_wdata),
    .m_wstrb_o     (m_wstrb),
    .m_wlast_o     (m_wlast),
    .m_wuser_o     (m_wuser),
    .m_bvalid_i    (m_bvalid),
    .m_bready_o    (m_bready),
    .m_bid_i       (m_bid),
    .m_bresp_i     (m_bresp),
    .m_arvalid_o   (m_arvalid),
    .m_arready_i   (m_arready),
    .m_arid_o      (m_arid),
    .m_araddr_o    (m_araddr),
    .m_arlen_o     (m_arlen),
    .m_arsize_o    (m_arsize),
    .m_arburst_o   (m_arburst),
    .m_rvalid_i    (m_rvalid),
    .m_rready_o    (m_rready),
    .m_rid_i       (m_rid),
    .m_rdata_i     (m_rdata),
    .m_rresp_i     (m_rresp),
    .m_rlast_i     (m_rlast),
    .m_ruser_i     (m_ruser),
    .apb_psel_i    (1'b0),
    .apb_penable_i (1'b0),
    .apb_pwrite_i  (1'b0),
    .apb_paddr_i   ('0),
    .apb_pwdata_i  ('0),
    .apb_pstrb_i   ('0),
    .apb_pprot_i   ('0),
    .apb_prdata_o  (apb_prdata),
    .apb_pready_o  (apb_pready),
    .apb_pslverr_o (apb_pslverr),
    .irq_o         (irq),
    .trace_o       (trace)
  );

  // MEMORY
  for (genvar mem = 0; mem < NMEM; mem++) begin : g_mem
    smoke_mem #(
      .LATENCY (MEM_LATENCY)
    ) u_mem (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .awvalid_i (m_awvalid[mem]),
      .awready_o (m_awready[mem]),
      .awid_i    (m_awid[mem]),
      .awaddr_i  (m_awaddr[mem]),
      .awlen_i   (m_awlen[mem]),
      .awsize_i  (m_awsize[mem]),
      .awburst_i (m_awburst[mem]),
      .wvalid_i  (m_wvalid[mem]),
      .wready_o  (m_wready[mem]),
      .wdata_i   (m_wdata[mem]),
      .wstrb_i   (m_wstrb[mem]),
      .wlast_i   (m_wlast[mem]),
      .wuser_i   (m_wuser[mem]),
      .bvalid_o  (m_bvalid[mem]),
      .bready_i  (m_bready[mem]),
      .bid_o     (m_bid[mem]),
      .bresp_o   (m_bresp[mem]),
      .arvalid_i (m_arvalid[mem]),
      .arready_o (m_arready[mem]),
      .arid_i    (m_arid[mem]),
      .araddr_i  (m_araddr[mem]),
      .arlen_i   (m_arlen[mem]),
      .arsize_i  (m_arsize[mem]),
      .arburst_i (m_arburst[mem]),
      .rvalid_o  (m_rvalid[mem]),
      .rready_i  (m_rready[mem]),
      .rid_o     (m_rid[mem]),
      .rdata_o   (m_rdata[mem]),
      .rresp_o   (m_rresp[mem]),
      .rlast_o   (m_rlast[mem]),
      .ruser_o   (m_ruser[mem])
    );
  end

  // COMMIT OUTCOMES
  int unsigned outcomes[outcome_e];
  int unsigned dirty_victims;
  line_addr_t  watch_line;
  int unsigned watch_hits;  // write hits on the watched line

  always @(negedge clk) begin
    for (int unsigned slice = 0; slice < NSLICES; slice++) begin
      if (rst_n && trace[slice].valid && trace[slice].op inside {OP_READ, OP_WRITE, OP_INSTALL}) begin
        outcomes[trace[slice].outcome]++;
        if (trace[slice].victim_dirty) dirty_victims++;
        if (trace[slice].line == watch_line && trace[slice].outcome == OUT_WR_HIT) watch_hits++;
        if (debug && trace[slice].line == watch_line) begin
          $display("  commit @%0d slice %0d %s port %0d", cycle, slice, trace[slice].outcome.name(),
                   trace[slice].port);
        end
      end
    end
  end

  // BURST QUEUES
  burst_c rd_queue[NPORTS][$];  // waiting for AR
  burst_c wr_queue[NPORTS][$];  // waiting for AW
  burst_c rd_pending[NPORTS][64][$];  // per ID, in AR order
  burst_c wr_pending[NPORTS][64][$];  // per ID, in AW order
  int unsigned max_live;  // bursts in flight per port in the random mix
  int unsigned rready_percent = 100;
  bit debug = $test$plusargs("debug");

  initial begin
    if (!$value$plusargs("watch=%h", watch_line)) watch_line = '1;
  end
  int unsigned bready_percent = 100;

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  // AR DRIVER
  task automatic ar_driver(int unsigned port);
    burst_c burst;
    forever begin
      while (rd_queue[port].size() == 0) begin
        s_arvalid[port] = 1'b0;
        next_cycle();
      end
      burst = rd_queue[port].pop_front();
      s_arvalid[port] = 1'b1;
      s_arid[port] = burst.id;
      s_araddr[port] = burst.addr;
      s_arlen[port] = AXLEN_W'(burst.len);
      s_arsize[port] = AXSIZE_W'(burst.size);
      s_arburst[port] = burst.kind;
      s_aruser[port] = burst.user;
      do @(negedge clk); while (!s_arready[port]);
      burst.request_cycle = cycle;
      rd_pending[port][burst.id].push_back(burst);
      next_cycle();
    end
  endtask

  // R MONITOR
  task automatic r_monitor(int unsigned port);
    burst_c burst;
    forever begin
      @(negedge clk);
      if (s_rvalid[port] && s_rready[port]) begin
        if (rd_pending[port][s_rid[port]].size() == 0) begin
          fail($sformatf("port %0d R beat with ID %0d and no read outstanding", port, s_rid[port]));
        end else begin
          addr_t low, high, bus_addr;
          axi_resp_e expected_resp;
          bit resp_free;
          logic [LANES-1:0] expected_user;
          logic [LANES-1:0] user_mask;
          burst = rd_pending[port][s_rid[port]][0];
          if (burst.beats_seen == 0) burst.first_cycle = cycle;
          burst.transfer(burst.beats_seen, low, high);
          // Poison of the bus lanes, and the code of the 32 B beat the transfer is cut from
          // Words of other ports may change under a read of a line that every port writes,
          // so only the port's own words are held to an expected value there.
          bus_addr = low & ~addr_t'(BUS_BYTES - 1);
          expected_resp = RESP_OKAY;
          resp_free = 1'b0;
          for (int unsigned word = 0; word < 4; word++) begin
            addr_t word_addr = (low & ~addr_t'(31)) + addr_t'(8 * word);
            if (!owned(port, word_addr)) resp_free = 1'b1;
            else if (exp_word_poisoned(word_addr)) expected_resp = RESP_SLVERR;
          end
          if (expected_resp == RESP_SLVERR) resp_free = 1'b0;
          user_mask = '0;
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            expected_user[lane] = exp_word_poisoned(bus_addr + addr_t'(8 * lane));
            user_mask[lane] = owned(port, bus_addr + addr_t'(8 * lane));
          end
          for (addr_t byte_addr = low; byte_addr <= high; byte_addr++) begin
            int unsigned lane = int'(byte_addr % BUS_BYTES);
            logic [7:0] expected = exp_byte(byte_addr);
            if (owned(port, byte_addr) && !exp_word_poisoned(byte_addr) &&
                s_rdata[port][lane*8+:8] !== expected) begin
              fail($sformatf("%s beat %0d byte %010h: read %02h, expected %02h", burst.describe(),
                             burst.beats_seen, byte_addr, s_rdata[port][lane*8+:8], expected));
              if (debug) $display("  beat %h", s_rdata[port]);
              break;
            end
          end
          if ((!resp_free && s_rresp[port] != expected_resp) ||
              (resp_free && !(s_rresp[port] inside {RESP_OKAY, RESP_SLVERR})) ||
              ((s_ruser[port] ^ expected_user) & user_mask) != '0) begin
            fail($sformatf("%s beat %0d: RRESP %0d RUSER %0h, expected %0d and %0h", burst.describe(),
                           burst.beats_seen, s_rresp[port], s_ruser[port], expected_resp, expected_user));
          end
          if (s_rlast[port] != (burst.beats_seen == burst.len)) begin
            fail($sformatf("%s beat %0d: RLAST %0d", burst.describe(), burst.beats_seen, s_rlast[port]));
          end
          burst.beats_seen++;
          if (s_rlast[port] || burst.beats_seen > burst.len) begin
            void'(rd_pending[port][s_rid[port]].pop_front());
            burst.done = 1'b1;
          end
        end
      end
    end
  endtask

  // AW AND W DRIVER
  task automatic w_driver(int unsigned port);
    burst_c burst;
    forever begin
      while (wr_queue[port].size() == 0) begin
        s_awvalid[port] = 1'b0;
        s_wvalid[port] = 1'b0;
        next_cycle();
      end
      burst = wr_queue[port].pop_front();
      s_awvalid[port] = 1'b1;
      s_wvalid[port] = 1'b0;
      s_awid[port] = burst.id;
      s_awaddr[port] = burst.addr;
      s_awlen[port] = AXLEN_W'(burst.len);
      s_awsize[port] = AXSIZE_W'(burst.size);
      s_awburst[port] = burst.kind;
      s_awuser[port] = burst.user;
      do @(negedge clk); while (!s_awready[port]);
      burst.request_cycle = cycle;
      wr_pending[port][burst.id].push_back(burst);
      next_cycle();
      s_awvalid[port] = 1'b0;
      for (int unsigned index = 0; index <= burst.len; index++) begin
        s_wvalid[port] = 1'b1;
        s_wdata[port] = burst.wdata[index][DATA_W-1:0];
        s_wstrb[port] = burst.wstrb[index][BUS_BYTES-1:0];
        s_wuser[port] = burst.wuser[index][LANES-1:0];
        s_wlast[port] = (index == burst.len);
        do @(negedge clk); while (!s_wready[port]);
        next_cycle();
      end
      s_wvalid[port] = 1'b0;
    end
  endtask

  // B MONITOR
  task automatic b_monitor(int unsigned port);
    burst_c burst;
    forever begin
      @(negedge clk);
      if (s_bvalid[port] && s_bready[port]) begin
        if (wr_pending[port][s_bid[port]].size() == 0) begin
          fail($sformatf("port %0d B with ID %0d and no write outstanding", port, s_bid[port]));
        end else begin
          burst = wr_pending[port][s_bid[port]].pop_front();
          if (debug) begin
            line_addr_t first, last;
            burst.lines(first, last);
            if (watch_line >= first && watch_line <= last) begin
              $display("  B @%0d %s", cycle, burst.describe());
              foreach (burst.wdata[index]) begin
                $display("    strb %h user %h data %h", burst.wstrb[index], burst.wuser[index], burst.wdata[index]);
              end
            end
          end
          if (s_bresp[port] != RESP_OKAY) fail($sformatf("%s: BRESP %0d", burst.describe(), s_bresp[port]));
          apply_write(burst);
          burst.done = 1'b1;
        end
      end
    end
  endtask

  // READY GENERATORS
  task automatic ready_driver(int unsigned port);
    forever begin
      next_cycle();
      s_rready[port] = ($urandom_range(1, 100) <= rready_percent);
      s_bready[port] = ($urandom_range(1, 100) <= bready_percent);
    end
  endtask

  // BURST HELPERS
  function automatic burst_c make_burst(bit write, int unsigned port, int unsigned id, addr_t addr,
                                        int unsigned len, int unsigned size, axi_burst_e kind,
                                        logic [AXUSER_W-1:0] user = '0);
    burst_c burst = new();
    burst.write = write;
    burst.port = port;
    burst.id = S_ID_W'(id);
    burst.addr = addr;
    burst.len = len;
    burst.size = size;
    burst.kind = kind;
    burst.user = user;
    return burst;
  endfunction

  function automatic void issue(burst_c burst);
    if (burst.write) wr_queue[burst.port].push_back(burst);
    else rd_queue[burst.port].push_back(burst);
  endfunction

  task automatic wait_done(burst_c burst);
    while (!burst.done) next_cycle();
  endtask

  task automatic read(int unsigned port, addr_t addr, int unsigned len, int unsigned size,
                      axi_burst_e kind = BURST_INCR, logic [AXUSER_W-1:0] user = '0,
                      output burst_c burst);
    burst = make_burst(1'b0, port, port, addr, len, size, kind, user);
    issue(burst);
    wait_done(burst);
  endtask

  task automatic write(int unsigned port, addr_t addr, int unsigned len, int unsigned size,
                       bit full, axi_burst_e kind = BURST_INCR, logic [AXUSER_W-1:0] user = '0);
    burst_c burst = make_burst(1'b1, port, port, addr, len, size, kind, user);
    fill_write(burst, full);
    issue(burst);
    wait_done(burst);
  endtask

  // One whole line as one burst of the bus width
  localparam int unsigned LINE_LEN = 64 / BUS_BYTES - 1;

  task automatic read_line(int unsigned port, addr_t addr, logic [AXUSER_W-1:0] user = '0);
    burst_c burst;
    read(port, addr, LINE_LEN, MAX_SIZE, BURST_INCR, user, burst);
  endtask

  task automatic expect_reads(addr_t addr, int unsigned expected, string what);
    if (line_reads(addr) != expected) begin
      fail($sformatf("%s: line %010h read from memory %0d times, expected %0d", what, addr,
                     line_reads(addr), expected));
    end
  endtask

  // DIRECTED TRAFFIC
  task automatic test_basic();
    addr_t addr;
    burst_c burst;
    burst_c pair[NPORTS];

    $display("read miss and hit on each port");
    for (int unsigned port = 0; port < NPORTS; port++) begin
      addr = PRIVATE_BASE + addr_t'(port) * 40'h1_0000 + 40'h40;
      read_line(port, addr);
      expect_reads(addr, 1, "read miss");
      read_line(port, addr);
      expect_reads(addr, 1, "read hit");
    end

    $display("full-line write, then read back");
    for (int unsigned port = 0; port < NPORTS; port++) begin
      addr = PRIVATE_BASE + addr_t'(port) * 40'h1_0000 + 40'h1000;
      write(port, addr, LINE_LEN, MAX_SIZE, 1'b1);
      read_line(port, addr);
      expect_reads(addr, 0, "full-line write miss");
    end

    $display("partial narrow write, then read back");
    for (int unsigned port = 0; port < NPORTS; port++) begin
      addr = PRIVATE_BASE + addr_t'(port) * 40'h1_0000 + 40'h2000;
      write(port, addr + 40'h4, 2, 2, 1'b0);
      read_line(port, addr);
      expect_reads(addr, 1, "partial write miss");
      write(port, addr + 40'h23, 0, 0, 1'b1);
      write(port, addr + 40'h30, 3, 1, 1'b0);
      read_line(port, addr);
      expect_reads(addr, 1, "partial write hit");
    end

    $display("write miss with the no-allocate hint, then read");
    for (int unsigned port = 0; port < NPORTS; port++) begin
      addr = PRIVATE_BASE + addr_t'(port) * 40'h1_0000 + 40'h3000;
      write(port, addr + 40'h8, 1, 3, 1'b0, BURST_INCR, {HINT_NOALLOC, 4'(port)});
      read_line(port, addr);
      expect_reads(addr, 1, "read after write-around");
      read_line(port, addr + 40'h40, {HINT_NOALLOC, 4'(port)});
      read_line(port, addr + 40'h40, {HINT_NOALLOC, 4'(port)});
      expect_reads(addr + 40'h40, 2, "no-allocate read miss");
    end

    $display("WRAP reads, critical word first");
    for (int unsigned port = 0; port < NPORTS; port++) begin
      addr = PRIVATE_BASE + addr_t'(port) * 40'h1_0000 + 40'h4000;
      read(port, addr + 40'h40 - BUS_BYTES, LINE_LEN, MAX_SIZE, BURST_WRAP, '0, burst);
      read(port, addr + 40'h80 + 40'h18, 7, 3, BURST_WRAP, '0, burst);
      read(port, addr + 40'h100 + 40'h60, 3, 5 < MAX_SIZE ? 5 : MAX_SIZE, BURST_WRAP, '0, burst);
    end

    $display("INCR bursts across lines and slices");
    for (int unsigned port = 0; port < NPORTS; port++) begin
      addr = PRIVATE_BASE + addr_t'(port) * 40'h1_0000 + 40'h5000;
      write(port, addr + 40'h20, 19, MAX_SIZE, 1'b0);
      read(port, addr + 40'h10, 21, MAX_SIZE, BURST_INCR, '0, burst);
      read(port, addr + 40'h7, 40, 3, BURST_INCR, '0, burst);
    end

    $display("every port reads one line together");
    addr = PRIVATE_BASE + 40'h8_0000;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      pair[port] = make_burst(1'b0, port, 3, addr, LINE_LEN, MAX_SIZE, BURST_INCR);
      issue(pair[port]);
    end
    for (int unsigned port = 0; port < NPORTS; port++) wait_done(pair[port]);
    expect_reads(addr, 1, "reads of one line from every port");

    $display("every port writes its own bytes of one line together");
    addr = PRIVATE_BASE + 40'h8_0040;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      pair[port] = make_burst(1'b1, port, 3, addr + addr_t'(port) * 40'h8, 0, 3, BURST_INCR);
      fill_write(pair[port], 1'b1);
      issue(pair[port]);
    end
    for (int unsigned port = 0; port < NPORTS; port++) wait_done(pair[port]);
    for (int unsigned port = 0; port < NPORTS; port++) read_line(port, addr);

    $display("poisoned writes: hit, write-around and write-back");
    for (int unsigned port = 0; port < NPORTS; port++) begin
      addr = PRIVATE_BASE + addr_t'(port) * 40'h1_0000 + 40'h7000;
      burst = make_burst(1'b1, port, port, addr, LINE_LEN, MAX_SIZE, BURST_INCR);
      fill_write(burst, 1'b1);
      burst.wuser[0][0] = 1'b1;
      issue(burst);
      wait_done(burst);
      read_line(port, addr);
      burst = make_burst(1'b1, port, port, addr + 40'h40, 0, 2, BURST_INCR, {HINT_NOALLOC, 4'(port)});
      fill_write(burst, 1'b1);
      burst.wuser[0] = '1;
      issue(burst);
      wait_done(burst);
      read_line(port, addr + 40'h40);
      write(port, addr + 40'h40, 0, 3, 1'b1);
      read_line(port, addr + 40'h40);
    end

    // The fill arrives early in the stream, so the line must install and later writes hit
    $display("write stream into a line while its fill is in flight");
    addr = PRIVATE_BASE + 40'h9_0000;
    watch_line = line_addr_t'(addr >> 6);
    watch_hits = 0;
    begin
      burst_c stream[$];
      for (int unsigned index = 0; index < 40; index++) begin
        stream.push_back(make_burst(1'b1, index % NPORTS, 5, addr + addr_t'(8 * (index % 8)), 0, 3,
                                    BURST_INCR));
        fill_write(stream[$], 1'b1);
        issue(stream[$]);
      end
      foreach (stream[index]) wait_done(stream[index]);
    end
    if (watch_hits == 0) fail("no write of the stream hit its line, so the install waited for the whole stream");
    read_line(0, addr);
  endtask

  // RANDOM MIX
  // Lines of one set of slice 0, dealt out to the ports, and lines of one set of slice 1 that
  // every port writes, so that victims, write-backs and merges occur
  localparam int unsigned ALIAS_LINES = 20;  // per port
  localparam int unsigned SHARED_WRITE_LINES = 24;
  addr_t alias_lines[NPORTS][$];
  addr_t shared_write_lines[$];

  function automatic void make_alias_lines();
    int unsigned count = 0;
    for (addr_t step = 0; count < ALIAS_LINES * NPORTS; step++) begin
      addr_t addr = ALIAS_BASE + (step << SET_STRIDE);
      if (slice_hash(line_addr_t'(addr >> 6), KBITS) == '0) begin
        alias_lines[count % NPORTS].push_back(addr);
        count++;
      end
    end
    for (addr_t step = 0; shared_write_lines.size() < SHARED_WRITE_LINES; step++) begin
      addr_t addr = SHARED_WRITE_BASE + (step << SET_STRIDE);
      if (slice_hash(line_addr_t'(addr >> 6), KBITS) == 1) shared_write_lines.push_back(addr);
    end
  endfunction

  function automatic addr_t random_private(int unsigned port);
    int unsigned pick = $urandom_range(0, 5);
    if (pick < 2) begin
      return alias_lines[port][$urandom_range(0, ALIAS_LINES - 1)] + addr_t'($urandom_range(0, 63));
    end else if (pick < 4) begin
      return shared_write_lines[$urandom_range(0, SHARED_WRITE_LINES - 1)] + addr_t'($urandom_range(0, 63));
    end
    return PRIVATE_BASE + addr_t'(port) * 40'h10_0000 + addr_t'($urandom_range(0, 16'h3fff));
  endfunction

  function automatic burst_c random_burst(int unsigned port);
    bit write = ($urandom_range(0, 1) == 0);
    bit shared = !write && ($urandom_range(0, 3) == 0);
    addr_t addr = shared ? SHARED_BASE + addr_t'($urandom_range(0, 16'h1fff)) : random_private(port);
    int unsigned size = $urandom_range(0, MAX_SIZE);
    int unsigned pick = $urandom_range(0, 9);
    int unsigned len;
    axi_burst_e kind;
    logic [AXUSER_W-1:0] user = {2'($urandom_range(0, 3)), 4'($urandom_range(0, 15))};
    burst_c burst;
    if (pick < 6) begin
      kind = BURST_INCR;
      len = (pick < 3) ? $urandom_range(0, 3) : $urandom_range(0, 15);
      if (pick == 0) begin
        size = MAX_SIZE;
        addr &= ~addr_t'(63);
        len = LINE_LEN;
      end
      // Keep INCR inside 4 KiB
      if ((addr & 40'hfff) + (addr_t'(len + 1) << size) > 40'h1000) addr &= ~addr_t'(40'hfff);
    end else if (pick < 9) begin
      kind = BURST_WRAP;
      len = (1 << $urandom_range(1, 4)) - 1;
      addr &= ~((addr_t'(1) << size) - 1);
    end else begin
      kind = BURST_FIXED;
      len = $urandom_range(0, 3);
    end
    burst = make_burst(write, port, $urandom_range(0, 3), addr, len, size, kind, user);
    if (write) fill_write(burst, $urandom_range(0, 2) == 0);
    return burst;
  endfunction

  task automatic random_port(int unsigned port, int unsigned count);
    burst_c live[$];
    burst_c burst;
    for (int unsigned index = 0; index < count; index++) begin
      bit blocked;
      burst = random_burst(port);
      do begin
        blocked = 1'b0;
        for (int position = live.size() - 1; position >= 0; position--) begin
          if (live[position].done) live.delete(position);
        end
        if (live.size() >= max_live) blocked = 1'b1;
        foreach (live[position]) begin
          if ((burst.write || live[position].write) && burst.overlaps(live[position])) blocked = 1'b1;
        end
        if (blocked) next_cycle();
      end while (blocked);
      live.push_back(burst);
      issue(burst);
    end
    foreach (live[position]) wait_done(live[position]);
  endtask

  task automatic test_random();
    int unsigned count;
    int unsigned finished = 0;
    if (!$value$plusargs("bursts=%d", count)) count = 300;
    if (!$value$plusargs("live=%d", max_live)) max_live = 8;
    if (!$value$plusargs("ready=%d", rready_percent)) rready_percent = 80;
    bready_percent = rready_percent;
    if (!$value$plusargs("poison=%d", poison_percent)) poison_percent = 5;
    count /= NPORTS;
    make_alias_lines();
    for (int unsigned port = 0; port < NPORTS; port++) begin
      fork
        automatic int unsigned this_port = port;
        begin
          random_port(this_port, count);
          finished++;
        end
      join_none
    end
    while (finished != NPORTS) next_cycle();
    rready_percent = 100;
    bready_percent = 100;

    // Read back every line written
    $display("random mix done, reading back %0d written bytes", exp_image.size());
    begin
      line_addr_t lines[$];
      line_addr_t last_line = '1;
      burst_c checks[$];
      foreach (exp_image[byte_addr]) begin
        if (line_addr_t'(byte_addr >> 6) != last_line) begin
          last_line = line_addr_t'(byte_addr >> 6);
          lines.push_back(last_line);
        end
      end
      foreach (lines[index]) begin
        addr_t addr = addr_t'(lines[index]) << 6;
        for (int unsigned port = 0; port < NPORTS; port++) begin
          if (addr >= SHARED_WRITE_BASE || port == index % NPORTS) begin
            checks.push_back(make_burst(1'b0, port, 1, addr, LINE_LEN, MAX_SIZE, BURST_INCR));
            issue(checks[$]);
          end
        end
      end
      foreach (checks[index]) wait_done(checks[index]);
    end
  endtask

  // READ-HIT LATENCY
  task automatic test_latency();
    burst_c burst;
    longint unsigned worst = 0;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      addr_t addr = PRIVATE_BASE + addr_t'(port) * 40'h1_0000 + 40'h6000;
      read_line(port, addr);
      repeat (50) next_cycle();
      read(port, addr, 0, MAX_SIZE, BURST_INCR, '0, burst);
      $display("port %0d read-hit latency: %0d cycles", port, burst.first_cycle - burst.request_cycle);
      if (burst.first_cycle - burst.request_cycle > worst) worst = burst.first_cycle - burst.request_cycle;
      repeat (50) next_cycle();
    end
    $display("unloaded read-hit latency, AR handshake to first R beat: %0d cycles (target at most 16)", worst);
    if (worst > 16) fail($sformatf("read-hit latency %0d cycles exceeds 16", worst));
  endtask

  // MAIN
  initial begin
    string test_name;
    int unsigned seed;
    longint unsigned init_cycles;
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    s_awvalid = '0;
    s_wvalid = '0;
    s_arvalid = '0;
    s_rready = '1;
    s_bready = '1;
    $display("smoke test %s, variant %s, seed %0d", test_name, VARIANT == VARIANT_SLC8 ? "slc8" : "slc2", seed);

    // An asynchronous reset needs its falling edge
    #1;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;
    for (int unsigned port = 0; port < NPORTS; port++) begin
      fork
        automatic int unsigned this_port = port;
        ar_driver(this_port);
        r_monitor(this_port);
        w_driver(this_port);
        b_monitor(this_port);
        ready_driver(this_port);
      join_none
    end

    // Initialization: every request port holds its ready signals low
    init_cycles = 0;
    while (!(&s_arready && &s_awready)) begin
      if (s_wready != '0) fail("WREADY raised during initialization");
      init_cycles++;
      next_cycle();
    end
    $display("request ports ready %0d cycles after reset", init_cycles);
    if (init_cycles < SETS) fail($sformatf("ports ready after %0d cycles, before the tag arrays were cleared", init_cycles));

    case (test_name)
      "basic": test_basic();
      "random": test_random();
      "latency": test_latency();
      default: fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) next_cycle();
    for (int unsigned port = 0; port < NPORTS; port++) begin
      if (rd_queue[port].size() != 0 || wr_queue[port].size() != 0) fail($sformatf("port %0d has bursts left", port));
      for (int unsigned id = 0; id < 64; id++) begin
        if (rd_pending[port][id].size() != 0) fail($sformatf("port %0d ID %0d: %0d reads unanswered", port, id, rd_pending[port][id].size()));
        if (wr_pending[port][id].size() != 0) fail($sformatf("port %0d ID %0d: %0d writes unanswered", port, id, wr_pending[port][id].size()));
      end
    end
    foreach (outcomes[outcome]) $display("  commits %-20s %0d", outcome.name(), outcomes[outcome]);
    $display("  dirty victims %0d, memory reads %0d lines, memory writes %0d lines", dirty_victims,
             mem_reads.size(), mem_writes.size());
    $display("%0d cycles", cycle);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  // WATCHDOG
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("watchdog=%d", limit)) limit = 200000;
    while (cycle < limit) @(posedge clk);
    fail($sformatf("watchdog: no completion after %0d cycles", limit));
    for (int unsigned port = 0; port < NPORTS; port++) begin
      for (int unsigned id = 0; id < 64; id++) begin
        foreach (rd_pending[port][id][index]) begin
          $display("  waiting: %s, %0d beats seen", rd_pending[port][id][index].describe(),
                   rd_pending[port][id][index].beats_seen);
        end
        foreach (wr_pending[port][id][index]) $display("  waiting: %s", wr_pending[port][id][index].describe());
      end
    end
    $display("RESULT: FAIL (watchdog)");
    $finish;
  end

endmodule
