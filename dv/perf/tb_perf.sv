// Top-level performance and partition isolation testbench.

module tb_perf;
  import slc_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam variant_e VARIANT = VARIANT_SLC2;
`else
  localparam variant_e VARIANT = VARIANT_SLC8;
`endif
  localparam int unsigned NPORTS = num_ports(VARIANT);
  localparam int unsigned NSLICES = num_slices(VARIANT);
  localparam int unsigned NMEM = num_mem_ports(VARIANT);
  localparam int unsigned DATA_W = port_data_width(VARIANT);
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned LANES = DATA_W / 64;
  localparam int unsigned BUS_BYTES = DATA_W / 8;
  localparam int unsigned BUS_SIZE = $clog2(BUS_BYTES);
  localparam int unsigned KBITS = slice_bits(VARIANT);
  localparam int unsigned IDS = 1 << S_ID_W;

  // TARGETS
  localparam real READ_BW_TARGET = (VARIANT == VARIANT_SLC8) ? 115.0 : 29.0;
  localparam int unsigned LATENCY_TARGET = 16;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_VERSION = 12'h010;
  localparam logic [11:0] REG_PART_CFG = 12'h100;
  localparam logic [11:0] REG_OCCUPANCY = 12'h200;
  localparam logic [11:0] REG_RD_HITS = 12'h240;
  localparam logic [11:0] REG_RD_MISSES = 12'h280;

  typedef logic [PA_W-1:0] addr_t;

  typedef struct {
    addr_t                 addr;
    logic [AXLEN_W-1:0]    len;
    logic [AXSIZE_W-1:0]   size;
    logic [S_ID_W-1:0]     id;
    logic [AXUSER_W-1:0]   user;
  } req_t;

  typedef struct {
    addr_t                 addr;
    logic [AXLEN_W-1:0]    len;
    logic [AXSIZE_W-1:0]   size;
    int unsigned           beat;
    longint unsigned       issued;
  } track_t;

  typedef struct {
    logic [DATA_W-1:0]     data;
    logic [STRB_W-1:0]     strb;
    logic                  last;
  } wbeat_t;

  typedef struct {
    logic [M_ID_W-1:0]     id;
    addr_t                 addr;
    logic [AXLEN_W-1:0]    len;
    logic [AXSIZE_W-1:0]   size;
    logic [1:0]            burst;
    longint unsigned       due;
  } mem_req_t;

  typedef struct {
    logic [M_ID_W-1:0]     id;
    longint unsigned       due;
  } mem_b_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;  // since the end of the last reset

  always #5 clk = ~clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // REQUEST PORTS
  logic [NPORTS-1:0]                s_awvalid;
  logic [NPORTS-1:0]                s_awready;
  logic [NPORTS-1:0][S_ID_W-1:0]    s_awid;
  logic [NPORTS-1:0][PA_W-1:0]      s_awaddr;
  logic [NPORTS-1:0][AXLEN_W-1:0]   s_awlen;
  logic [NPORTS-1:0][AXSIZE_W-1:0]  s_awsize;
  logic [NPORTS-1:0][AXUSER_W-1:0]  s_awuser;
  logic [NPORTS-1:0]                s_wvalid;
  logic [NPORTS-1:0]                s_wready;
  logic [NPORTS-1:0][DATA_W-1:0]    s_wdata;
  logic [NPORTS-1:0][STRB_W-1:0]    s_wstrb;
  logic [NPORTS-1:0]                s_wlast;
  logic [NPORTS-1:0]                s_bvalid;
  logic [NPORTS-1:0][S_ID_W-1:0]    s_bid;
  logic [NPORTS-1:0][1:0]           s_bresp;
  logic [NPORTS-1:0]                s_arvalid;
  logic [NPORTS-1:0]                s_arready;
  logic [NPORTS-1:0][S_ID_W-1:0]    s_arid;
  logic [NPORTS-1:0][PA_W-1:0]      s_araddr;
  logic [NPORTS-1:0][AXLEN_W-1:0]   s_arlen;
  logic [NPORTS-1:0][AXSIZE_W-1:0]  s_arsize;
  logic [NPORTS-1:0][AXUSER_W-1:0]  s_aruser;
  logic [NPORTS-1:0]                s_rvalid;
  logic [NPORTS-1:0][S_ID_W-1:0]    s_rid;
  logic [NPORTS-1:0][DATA_W-1:0]    s_rdata;
  logic [NPORTS-1:0][1:0]           s_rresp;
  logic [NPORTS-1:0]                s_rlast;
  logic [NPORTS-1:0][LANES-1:0]     s_ruser;

  // MEMORY PORTS
  logic [NMEM-1:0]                  m_awvalid;
  logic [NMEM-1:0][M_ID_W-1:0]      m_awid;
  logic [NMEM-1:0][PA_W-1:0]        m_awaddr;
  logic [NMEM-1:0][AXLEN_W-1:0]     m_awlen;
  logic [NMEM-1:0][AXSIZE_W-1:0]    m_awsize;
  logic [NMEM-1:0][1:0]             m_awburst;
  logic [NMEM-1:0]                  m_wvalid;
  logic [NMEM-1:0][DATA_W-1:0]      m_wdata;
  logic [NMEM-1:0][STRB_W-1:0]      m_wstrb;
  logic [NMEM-1:0]                  m_wlast;
  logic [NMEM-1:0][LANES-1:0]       m_wuser;
  logic [NMEM-1:0]                  m_bvalid;
  logic [NMEM-1:0]                  m_bready;
  logic [NMEM-1:0][M_ID_W-1:0]      m_bid;
  logic [NMEM-1:0]                  m_arvalid;
  logic [NMEM-1:0][M_ID_W-1:0]      m_arid;
  logic [NMEM-1:0][PA_W-1:0]        m_araddr;
  logic [NMEM-1:0][AXLEN_W-1:0]     m_arlen;
  logic [NMEM-1:0][AXSIZE_W-1:0]    m_arsize;
  logic [NMEM-1:0][1:0]             m_arburst;
  logic [NMEM-1:0]                  m_rvalid;
  logic [NMEM-1:0]                  m_rready;
  logic [NMEM-1:0][M_ID_W-1:0]      m_rid;
  logic [NMEM-1:0][DATA_W-1:0]      m_rdata;
  logic [NMEM-1:0]                  m_rlast;

  // APB
  logic        apb_psel = 1'b0;
  logic        apb_penable = 1'b0;
  logic        apb_pwrite = 1'b0;
  logic [11:0] apb_paddr = '0;
  logic [31:0] apb_pwdata = '0;
  logic [3:0]  apb_pstrb = '0;
  logic [31:0] apb_prdata;
  logic        apb_pready;
  logic        apb_pslverr;
  logic        irq;

  trace_t [NSLICES-1:0] trace;

  slc_top #(.VARIANT(VARIANT)) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .s_awvalid_i    (s_awvalid),
    .s_awready_o    (s_awready),
    .s_awid_i       (s_awid),
    .s_awaddr_i     (s_awaddr),
    .s_awlen_i      (s_awlen),
    .s_awsize_i     (s_awsize),
    .s_awburst_i    ({NPORTS{BURST_INCR}}),
    .s_awlock_i     ('0),
    .s_awcache_i    ('0),
    .s_awprot_i     ('0),
    .s_awqos_i      ('0),
    .s_awregion_i   ('0),
    .s_awuser_i     (s_awuser),
    .s_wvalid_i     (s_wvalid),
    .s_wready_o     (s_wready),
    .s_wdata_i      (s_wdata),
    .s_wstrb_i      (s_wstrb),
    .s_wlast_i      (s_wlast),
    .s_wuser_i      ('0),
    .s_bvalid_o     (s_bvalid),
    .s_bready_i     ({NPORTS{1'b1}}),
    .s_bid_o        (s_bid),
    .s_bresp_o      (s_bresp),
    .s_arvalid_i    (s_arvalid),
    .s_arready_o    (s_arready),
    .s_arid_i       (s_arid),
    .s_araddr_i     (s_araddr),
    .s_arlen_i      (s_arlen),
    .s_arsize_i     (s_arsize),
    .s_arburst_i    ({NPORTS{BURST_INCR}}),
    .s_arlock_i     ('0),
    .s_arcache_i    ('0),
    .s_arprot_i     ('0),
    .s_arqos_i      ('0),
    .s_arregion_i   ('0),
    .s_aruser_i     (s_aruser),
    .s_rvalid_o     (s_rvalid),
    .s_rready_i     ({NPORTS{1'b1}}),
    .s_rid_o        (s_rid),
    .s_rdata_o      (s_rdata),
    .s_rresp_o      (s_rresp),
    .s_rlast_o      (s_rlast),
    .s_ruser_o      (s_ruser),
    .m_awvalid_o    (m_awvalid),
    .m_awready_i    ({NMEM{1'b1}}),
    .m_awid_o       (m_awid),
    .m_awaddr_o     (m_awaddr),
    .m_awlen_o      (m_awlen),
    .m_awsize_o     (m_awsize),
    .m_awburst_o    (m_awburst),
    .m_wvalid_o     (m_wvalid),
    .m_wready_i     ({NMEM{1'b1}}),
    .m_wdata_o      (m_wdata),
    .m_wstrb_o      (m_wstrb),
    .m_wlast_o      (m_wlast),
    .m_wuser_o      (m_wuser),
    .m_bvalid_i     (m_bvalid),
    .m_bready_o     (m_bready),
    .m_bid_i        (m_bid),
    .m_bresp_i      ('0),
    .m_arvalid_o    (m_arvalid),
    .m_arready_i    ({NMEM{1'b1}}),
    .m_arid_o       (m_arid),
    .m_araddr_o     (m_araddr),
    .m_arlen_o      (m_arlen),
    .m_arsize_o     (m_arsize),
    .m_arburst_o    (m_arburst),
    .m_rvalid_i     (m_rvalid),
    .m_rready_o     (m_rready),
    .m_rid_i        (m_rid),
    .m_rdata_i      (m_rdata),
    .m_rresp_i      ('0),
    .m_rlast_i      (m_rlast),
    .m_ruser_i      ('0),
    .apb_psel_i     (apb_psel),
    .apb_penable_i  (apb_penable),
    .apb_pwrite_i   (apb_pwrite),
    .apb_paddr_i    (apb_paddr),
    .apb_pwdata_i   (apb_pwdata),
    .apb_pstrb_i    (apb_pstrb),
    .apb_pprot_i    ('0),
    .apb_prdata_o   (apb_prdata),
    .apb_pready_o   (apb_pready),
    .apb_pslverr_o  (apb_pslverr),
    .irq_o          (irq),
    .trace_o        (trace)
  );

  // RESULTS
  int unsigned errors = 0;
  string test_name;
  string variant_name = (VARIANT == VARIANT_SLC8) ? "slc8" : "slc2";
  int unsigned seed;

  function automatic string make_target();
    return $sformatf("make test VARIANT=%s SEED=%0d", variant_name, seed);
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Every 64-bit word of memory holds its own address, so any read can be checked.
  function automatic logic [63:0] word_at(addr_t addr);
    return {24'h5AC3E1, addr[PA_W-1:3], 3'b000};
  endfunction

  function automatic logic [DATA_W-1:0] bus_data(addr_t addr);
    logic [DATA_W-1:0] data;
    addr_t base = addr & ~addr_t'(BUS_BYTES - 1);
    for (int unsigned lane = 0; lane < LANES; lane++) data[64*lane +: 64] = word_at(base + 8 * lane);
    return data;
  endfunction

  function automatic addr_t line_addr(int unsigned slice, int unsigned set, int unsigned tag);
    line_addr_t line = line_of(SLICE_W'(slice), SET_W'(set), MAX_TAG_W'(tag), KBITS);
    return {line, 6'b0};
  endfunction

  // REQUESTERS
  req_t ar_queue[NPORTS][$];
  req_t aw_queue[NPORTS][$];
  wbeat_t w_queue[NPORTS][$];
  track_t rd_live[NPORTS][IDS][$];
  int unsigned rd_outstanding[NPORTS];
  int unsigned wr_outstanding[NPORTS];
  longint unsigned r_beats[NPORTS];
  longint unsigned ar_stalls[NPORTS];
  longint unsigned rd_done[NPORTS];
  longint unsigned lat_max[NPORTS];
  longint unsigned lat_sum[NPORTS];
  longint unsigned lat_count[NPORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NPORTS; p++) begin
      if (!rst_n) begin
        s_arvalid[p] <= 1'b0;
        s_awvalid[p] <= 1'b0;
        s_wvalid[p] <= 1'b0;
      end else begin
        automatic bit ar_busy = s_arvalid[p];
        automatic bit aw_busy = s_awvalid[p];
        automatic bit w_busy = s_wvalid[p];

        // AR
        if (s_arvalid[p] && s_arready[p]) begin
          automatic track_t entry;
          entry.addr = s_araddr[p];
          entry.len = s_arlen[p];
          entry.size = s_arsize[p];
          entry.beat = 0;
          entry.issued = cycle;
          rd_live[p][s_arid[p]].push_back(entry);
          ar_busy = 1'b0;
        end
        if (ar_busy) ar_stalls[p]++;
        if (!ar_busy && ar_queue[p].size() > 0) begin
          automatic req_t head = ar_queue[p].pop_front();
          s_arvalid[p] <= 1'b1;
          s_arid[p] <= head.id;
          s_araddr[p] <= head.addr;
          s_arlen[p] <= head.len;
          s_arsize[p] <= head.size;
          s_aruser[p] <= head.user;
        end else if (!ar_busy) begin
          s_arvalid[p] <= 1'b0;
        end

        // AW
        if (s_awvalid[p] && s_awready[p]) aw_busy = 1'b0;
        if (!aw_busy && aw_queue[p].size() > 0) begin
          automatic req_t head = aw_queue[p].pop_front();
          s_awvalid[p] <= 1'b1;
          s_awid[p] <= head.id;
          s_awaddr[p] <= head.addr;
          s_awlen[p] <= head.len;
          s_awsize[p] <= head.size;
          s_awuser[p] <= head.user;
        end else if (!aw_busy) begin
          s_awvalid[p] <= 1'b0;
        end

        // W
        if (s_wvalid[p] && s_wready[p]) w_busy = 1'b0;
        if (!w_busy && w_queue[p].size() > 0) begin
          automatic wbeat_t head = w_queue[p].pop_front();
          s_wvalid[p] <= 1'b1;
          s_wdata[p] <= head.data;
          s_wstrb[p] <= head.strb;
          s_wlast[p] <= head.last;
        end else if (!w_busy) begin
          s_wvalid[p] <= 1'b0;
        end

        // R
        if (s_rvalid[p]) begin
          automatic logic [S_ID_W-1:0] id = s_rid[p];
          r_beats[p]++;
          if (rd_live[p][id].size() == 0) begin
            fail($sformatf("port %0d: R beat for ID %0d with no read outstanding", p, id));
          end else begin
            automatic track_t entry = rd_live[p][id][0];
            automatic addr_t beat_addr = (entry.addr & ~addr_t'((1 << entry.size) - 1)) + (entry.beat << entry.size);
            if (entry.beat == 0) begin
              automatic longint unsigned latency = cycle - entry.issued;
              if (latency > lat_max[p]) lat_max[p] = latency;
              lat_sum[p] += latency;
              lat_count[p]++;
            end
            if (s_rresp[p] != RESP_OKAY)
              fail($sformatf("port %0d: RRESP %0d at 0x%010h", p, s_rresp[p], beat_addr));
            if (s_rdata[p] !== bus_data(beat_addr))
              fail($sformatf("port %0d: read data mismatch at 0x%010h", p, beat_addr));
            if (s_rlast[p] !== (entry.beat == entry.len))
              fail($sformatf("port %0d: RLAST %0b on beat %0d of %0d", p, s_rlast[p], entry.beat, entry.len + 1));
            if (entry.beat == entry.len) begin
              void'(rd_live[p][id].pop_front());
              rd_outstanding[p]--;
              rd_done[p]++;
            end else begin
              rd_live[p][id][0].beat = entry.beat + 1;
            end
          end
        end

        // B
        if (s_bvalid[p]) begin
          if (s_bresp[p] != RESP_OKAY) fail($sformatf("port %0d: BRESP %0d", p, s_bresp[p]));
          if (wr_outstanding[p] == 0) fail($sformatf("port %0d: B with no write outstanding", p));
          else wr_outstanding[p]--;
        end
      end
    end
  end

  task automatic read(int unsigned port, addr_t addr, int unsigned bytes, int unsigned id, int unsigned part,
                      int unsigned hint = 0);
    req_t request;
    request.addr = addr;
    request.size = AXSIZE_W'(bytes < BUS_BYTES ? $clog2(bytes) : BUS_SIZE);
    request.len = AXLEN_W'(bytes / (1 << request.size) - 1);
    request.id = S_ID_W'(id);
    request.user = AXUSER_W'({hint[1:0], part[3:0]});
    rd_outstanding[port]++;
    ar_queue[port].push_back(request);
  endtask

  // Full-width beats with every strobe set, carrying the memory pattern
  task automatic write(int unsigned port, addr_t addr, int unsigned bytes, int unsigned id, int unsigned part,
                       int unsigned hint = 0);
    req_t request;
    int unsigned beats = (bytes + BUS_BYTES - 1) / BUS_BYTES;
    request.addr = addr;
    request.size = AXSIZE_W'(BUS_SIZE);
    request.len = AXLEN_W'(beats - 1);
    request.id = S_ID_W'(id);
    request.user = AXUSER_W'({hint[1:0], part[3:0]});
    wr_outstanding[port]++;
    aw_queue[port].push_back(request);
    for (int unsigned beat = 0; beat < beats; beat++) begin
      wbeat_t data;
      data.data = bus_data(addr + beat * BUS_BYTES);
      data.strb = '1;
      data.last = (beat == beats - 1);
      w_queue[port].push_back(data);
    end
  endtask

  function automatic bit port_idle(int unsigned port);
    return ar_queue[port].size() == 0 && aw_queue[port].size() == 0 && w_queue[port].size() == 0 &&
           rd_outstanding[port] == 0 && wr_outstanding[port] == 0 && !s_arvalid[port] && !s_awvalid[port] &&
           !s_wvalid[port];
  endfunction

  task automatic wait_port_idle(int unsigned port, int unsigned limit = 20000);
    longint unsigned start = cycle;
    while (!port_idle(port)) begin
      @(posedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("port %0d: %0d reads and %0d writes still outstanding after %0d cycles", port,
                       rd_outstanding[port], wr_outstanding[port], limit));
        finish();
      end
    end
  endtask

  task automatic wait_idle(int unsigned limit = 20000);
    for (int unsigned p = 0; p < NPORTS; p++) wait_port_idle(p, limit);
    repeat (4) @(posedge clk);
  endtask

  // MEMORY MODEL
  // In-order responses per port with a fixed latency from the AR or the last W beat. The block takes R and
  // B at once, so there is no backpressure.
  int unsigned mem_latency = 40;
  mem_req_t mem_rd[NMEM][$];
  mem_b_t mem_b[NMEM][$];
  logic [M_ID_W-1:0] mem_aw_ids[NMEM][$];
  int unsigned mem_beat[NMEM];
  longint unsigned mem_r_beats[NMEM];
  longint unsigned mem_w_beats[NMEM];
  longint unsigned mem_reads;
  int unsigned mem_in_flight;
  int unsigned mem_peak_in_flight;

  function automatic addr_t mem_beat_addr(mem_req_t request, int unsigned beat);
    int unsigned bytes = 1 << request.size;
    int unsigned total = bytes * (request.len + 1);
    addr_t base = request.addr & ~addr_t'(bytes - 1);
    addr_t wrap_base;
    if (request.burst != BURST_WRAP) return base + beat * bytes;
    wrap_base = base & ~addr_t'(total - 1);
    return wrap_base + ((base - wrap_base + beat * bytes) % total);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rvalid <= '0;
      m_bvalid <= '0;
      mem_in_flight = 0;
    end else begin
      for (int m = 0; m < NMEM; m++) begin
        automatic bit r_busy = m_rvalid[m];
        automatic bit b_busy = m_bvalid[m];

        // AR
        if (m_arvalid[m]) begin
          automatic mem_req_t request;
          request.id = m_arid[m];
          request.addr = m_araddr[m];
          request.len = m_arlen[m];
          request.size = m_arsize[m];
          request.burst = m_arburst[m];
          request.due = cycle + mem_latency;
          if (m_arsize[m] != BUS_SIZE) fail($sformatf("memory port %0d: ARSIZE %0d", m, m_arsize[m]));
          mem_rd[m].push_back(request);
          mem_in_flight++;
          mem_reads++;
        end

        // R
        if (m_rvalid[m] && m_rready[m]) begin
          r_busy = 1'b0;
          mem_r_beats[m]++;
          if (mem_beat[m] == mem_rd[m][0].len) begin
            void'(mem_rd[m].pop_front());
            mem_beat[m] = 0;
            mem_in_flight--;
          end else begin
            mem_beat[m]++;
          end
        end
        if (!r_busy && mem_rd[m].size() > 0 && mem_rd[m][0].due <= cycle) begin
          m_rvalid[m] <= 1'b1;
          m_rid[m] <= mem_rd[m][0].id;
          m_rdata[m] <= bus_data(mem_beat_addr(mem_rd[m][0], mem_beat[m]));
          m_rlast[m] <= (mem_beat[m] == mem_rd[m][0].len);
        end else if (!r_busy) begin
          m_rvalid[m] <= 1'b0;
        end

        // AW, W
        if (m_awvalid[m]) mem_aw_ids[m].push_back(m_awid[m]);
        if (m_wvalid[m]) begin
          mem_w_beats[m]++;
          if (m_wlast[m]) begin
            automatic mem_b_t response;
            if (mem_aw_ids[m].size() == 0) begin
              fail($sformatf("memory port %0d: WLAST before its AW", m));
            end else begin
              response.id = mem_aw_ids[m].pop_front();
              response.due = cycle + mem_latency;
              mem_b[m].push_back(response);
            end
          end
        end

        // B
        if (m_bvalid[m] && m_bready[m]) b_busy = 1'b0;
        if (!b_busy && mem_b[m].size() > 0 && mem_b[m][0].due <= cycle) begin
          automatic mem_b_t response = mem_b[m].pop_front();
          m_bvalid[m] <= 1'b1;
          m_bid[m] <= response.id;
        end else if (!b_busy) begin
          m_bvalid[m] <= 1'b0;
        end
      end
      if (mem_in_flight > mem_peak_in_flight) mem_peak_in_flight = mem_in_flight;
    end
  end

  // COMMIT TRACE
  longint unsigned rd_hits[PARTS];
  longint unsigned rd_misses[PARTS];
  longint unsigned installs[PARTS];
  longint unsigned evictions[PARTS];
  longint unsigned trace_reads;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < NSLICES; s++) begin
        if (trace[s].valid) begin
          automatic trace_t record = trace[s];
          if (record.op == OP_READ) begin
            case (record.outcome)
              OUT_RD_HIT: rd_hits[record.part]++;
              OUT_RD_MISS, OUT_RD_MISS_NOALLOC, OUT_RD_MERGE, OUT_RD_FORWARD: rd_misses[record.part]++;
              default: ;
            endcase
          end
          if (record.outcome == OUT_INSTALL) installs[record.part]++;
          if (record.victim_valid) evictions[record.victim_part]++;
        end
      end
    end
  end

  function automatic longint unsigned total_misses();
    longint unsigned sum = 0;
    for (int part = 0; part < PARTS; part++) sum += rd_misses[part];
    return sum;
  endfunction

  function automatic longint unsigned total_installs();
    longint unsigned sum = 0;
    for (int part = 0; part < PARTS; part++) sum += installs[part];
    return sum;
  endfunction

  // APB DRIVER
  // Signals change on the falling edge, so no two accesses meet in one time step.
  task automatic apb_access(bit write_access, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output logic slverr);
    @(negedge clk);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write_access;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = write_access ? strb : 4'b0000;
    @(negedge clk);
    apb_penable = 1'b1;
    do @(posedge clk); while (!apb_pready);
    rdata = apb_prdata;
    slverr = apb_pslverr;
    @(negedge clk);
    apb_psel = 1'b0;
    apb_penable = 1'b0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    logic slverr;
    apb_access(1'b1, addr, data, strb, unused, slverr);
    if (slverr) fail($sformatf("APB write to 0x%03h answered PSLVERR", addr));
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    logic slverr;
    apb_access(1'b0, addr, '0, '0, data, slverr);
    if (slverr) fail($sformatf("APB read of 0x%03h answered PSLVERR", addr));
  endtask

  // Way mask only, the decay and epoch bytes keep their values
  task automatic slc_part_set(int unsigned part, logic [WAYS-1:0] ways);
    logic [31:0] value;
    apb_write(REG_PART_CFG + 12'(4 * part), {16'h0000, ways}, 4'b0011);
    apb_read(REG_PART_CFG + 12'(4 * part), value);
    if (value[15:0] != ways)
      fail($sformatf("PART_CFG%0d reads 0x%08h after writing ways 0x%04h", part, value, ways));
  endtask

  task automatic slc_commit();
    logic [31:0] previous, current, status;
    apb_read(REG_VERSION, previous);
    apb_write(REG_COMMIT, 32'h1, 4'b0001);
    apb_read(REG_STATUS, status);
    apb_read(REG_VERSION, current);
    if (!status[0]) fail("STATUS.COMMIT_DONE clear after a commit");
    if (current[7:0] != 8'(previous[7:0] + 1))
      fail($sformatf("VERSION went from %0d to %0d over one commit", previous[7:0], current[7:0]));
  endtask

  // RESET
  task automatic clear_state();
    for (int p = 0; p < NPORTS; p++) begin
      ar_queue[p].delete();
      aw_queue[p].delete();
      w_queue[p].delete();
      for (int id = 0; id < IDS; id++) rd_live[p][id].delete();
      rd_outstanding[p] = 0;
      wr_outstanding[p] = 0;
      r_beats[p] = 0;
      ar_stalls[p] = 0;
      rd_done[p] = 0;
      lat_max[p] = 0;
      lat_sum[p] = 0;
      lat_count[p] = 0;
    end
    for (int m = 0; m < NMEM; m++) begin
      mem_rd[m].delete();
      mem_b[m].delete();
      mem_aw_ids[m].delete();
      mem_beat[m] = 0;
      mem_r_beats[m] = 0;
      mem_w_beats[m] = 0;
    end
    mem_reads = 0;
    mem_peak_in_flight = 0;
    for (int part = 0; part < PARTS; part++) begin
      rd_hits[part] = 0;
      rd_misses[part] = 0;
      installs[part] = 0;
      evictions[part] = 0;
    end
  endtask

  // Requesters and memory are reset with the block, as AXI requires.
  task automatic reset_block();
    logic [31:0] status;
    longint unsigned start;
    // An asynchronous reset needs its falling edge, so it moves off the clock edges.
    #1;
    rst_n = 1'b0;
    repeat (16) @(posedge clk);
    clear_state();
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    start = cycle;
    do begin
      repeat (16) @(posedge clk);
      apb_read(REG_STATUS, status);
      if (cycle - start > 5000) begin
        fail("STATUS.INIT_DONE still clear 5,000 cycles after reset");
        finish();
      end
    end while (!status[1]);
  endtask

  task automatic finish();
    if (errors == 0) begin
      $display("RESULT: PASS");
      $finish;
    end else begin
      $display("RESULT: FAIL (%0d errors)", errors);
      $fatal(1, "test %s failed", test_name);
    end
    forever @(posedge clk);
  endtask

  // Waits for the fills to install, because a read that meets its line's MSHR still open is not a hit.
  task automatic wait_installs(longint unsigned expected, int unsigned part = PARTS, int unsigned limit = 5000);
    longint unsigned start = cycle;
    forever begin
      longint unsigned seen = (part == PARTS) ? total_installs() : installs[part];
      if (seen >= expected) break;
      if (cycle - start > limit) begin
        fail($sformatf("%0d of %0d installs seen after %0d cycles", seen, expected, limit));
        break;
      end
      @(posedge clk);
    end
    repeat (8) @(posedge clk);
  endtask

  // READ-HIT BANDWIDTH
  localparam int unsigned BW_LINES = 256;  // per port
  localparam int unsigned BW_RAMP = 300;
  localparam int unsigned BW_WINDOW = 3000;
  localparam int unsigned BW_IDS = 8;

  bit stream_stop;

  function automatic addr_t bw_base(int unsigned port);
    return 40'h00_1000_0000 + (addr_t'(port) << 20) + 64 * 37 * port;
  endfunction

  task automatic stream_reads(int unsigned port, int unsigned bytes, int unsigned offset);
    int unsigned index = 0;
    while (!stream_stop) begin
      int unsigned line = index % BW_LINES;
      int unsigned half = (bytes < 64) ? (index / BW_LINES) % 2 : 0;
      addr_t addr;
      // An offset burst covers lines 2i and 2i+1, with the odd starts in a second sweep. Two ops on one line
      // back to back would measure the same-set hold of the tag pipeline instead of the data path.
      if (offset != 0) line = (2 * index) % BW_LINES + (2 * index / BW_LINES) % 2;
      addr = bw_base(port) + 64 * line + 32 * half + offset;
      if (addr[11:0] + bytes > 4096) begin
        index++;
      end else if (ar_queue[port].size() < 4) begin
        read(port, addr, bytes, index % BW_IDS, 0);
        index++;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic test_read_bw();
    int unsigned bytes, offset;
    longint unsigned beats_start[NPORTS], stalls_start[NPORTS], beats_total, misses_start, reads_start;
    real figure;
    string shape;

    if (!$value$plusargs("burst_bytes=%d", bytes)) bytes = 64;
    if (!$value$plusargs("offset=%d", offset)) offset = 0;
    shape = $sformatf("%0d B bursts%s", bytes, offset ? $sformatf(" at a %0d B offset", offset) : "");

    // warm the set, one extra line for an offset burst
    for (int unsigned line = 0; line < BW_LINES + (offset ? 1 : 0); line++)
      for (int unsigned p = 0; p < NPORTS; p++) begin
        while (ar_queue[p].size() >= 8) @(posedge clk);
        read(p, bw_base(p) + 64 * line, 64, line % BW_IDS, 0);
      end
    wait_idle();
    wait_installs(NPORTS * (BW_LINES + (offset ? 1 : 0)));
    if (total_misses() != NPORTS * (BW_LINES + (offset ? 1 : 0)))
      fail($sformatf("warm-up saw %0d read misses, expected one per line", total_misses()));

    // stream
    stream_stop = 1'b0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      automatic int unsigned port = p;
      fork
        stream_reads(port, bytes, offset);
      join_none
    end
    repeat (BW_RAMP) @(posedge clk);
    for (int unsigned p = 0; p < NPORTS; p++) begin
      beats_start[p] = r_beats[p];
      stalls_start[p] = ar_stalls[p];
    end
    misses_start = total_misses();
    reads_start = mem_reads;
    repeat (BW_WINDOW) @(posedge clk);
    beats_total = 0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      longint unsigned beats = r_beats[p] - beats_start[p];
      beats_total += beats;
      $display("port %0d: %0.1f B/cycle, AR waiting for ARREADY in %0.1f%% of cycles", p,
               real'(beats * BUS_BYTES) / BW_WINDOW, 100.0 * (ar_stalls[p] - stalls_start[p]) / BW_WINDOW);
    end
    if (total_misses() != misses_start)
      fail($sformatf("%0d read misses in the window, the working set was not resident", total_misses() - misses_start));
    if (mem_reads != reads_start) fail($sformatf("%0d memory reads in the window", mem_reads - reads_start));
    stream_stop = 1'b1;
    wait_idle();

    figure = real'(beats_total * BUS_BYTES) / BW_WINDOW;
    $display("read-hit bandwidth, %s: %0.1f B/cycle, target %0.0f (%s)", shape, figure, READ_BW_TARGET,
             make_target());
    if (figure < READ_BW_TARGET)
      fail($sformatf("read-hit bandwidth %0.1f B/cycle is below the target of %0.0f", figure, READ_BW_TARGET));
  endtask

  // READ-HIT LATENCY
  localparam int unsigned LAT_LINES = 8;  // per port

  task automatic test_latency();
    longint unsigned worst = 0, sum = 0, count = 0;
    int unsigned worst_port = 0;

    for (int unsigned p = 0; p < NPORTS; p++)
      for (int unsigned line = 0; line < LAT_LINES; line++) read(p, bw_base(p) + 64 * 5 * line, 64, line, 0);
    wait_idle();
    wait_installs(NPORTS * LAT_LINES);
    for (int unsigned p = 0; p < NPORTS; p++) begin
      lat_max[p] = 0;
      lat_sum[p] = 0;
      lat_count[p] = 0;
    end

    // one read in the block at a time
    for (int unsigned p = 0; p < NPORTS; p++)
      for (int unsigned line = 0; line < LAT_LINES; line++) begin
        longint unsigned misses = total_misses();
        read(p, bw_base(p) + 64 * 5 * line, 64, line + 8, 0);
        wait_port_idle(p, 1000);
        if (total_misses() != misses) fail($sformatf("port %0d: read of resident line %0d missed", p, line));
        repeat (10) @(posedge clk);
      end

    for (int unsigned p = 0; p < NPORTS; p++) begin
      $display("port %0d: read-hit latency max %0d, mean %0.1f cycles over %0d reads", p, lat_max[p],
               real'(lat_sum[p]) / lat_count[p], lat_count[p]);
      if (lat_max[p] > worst) begin
        worst = lat_max[p];
        worst_port = p;
      end
      sum += lat_sum[p];
      count += lat_count[p];
    end
    if (count != NPORTS * LAT_LINES) fail($sformatf("%0d latency samples, expected %0d", count, NPORTS * LAT_LINES));
    $display("read-hit latency: %0d cycles worst (port %0d), mean %0.1f, target %0d (%s)", worst, worst_port,
             real'(sum) / count, LATENCY_TARGET, make_target());
    if (worst > LATENCY_TARGET)
      fail($sformatf("read-hit latency %0d cycles is above the target of %0d", worst, LATENCY_TARGET));
  endtask

  // MEMORY BANDWIDTH
  localparam int unsigned MEM_RAMP = 600;
  localparam int unsigned MEM_WINDOW = 3000;
  localparam int unsigned MEM_IDS = 16;

  task automatic stream_misses(int unsigned port);
    int unsigned index = 0;
    while (!stream_stop) begin
      if (ar_queue[port].size() < 4) begin
        read(port, 40'h00_4000_0000 + (addr_t'(port) << 24) + 64 * index, 64, index % MEM_IDS, 0);
        index++;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic test_mem_bw();
    longint unsigned beats_start[NMEM], rd_start[NPORTS], beats = 0, port_beats = 0;
    real figure, requester;
    int unsigned peak;

    mem_latency = 150;
    stream_stop = 1'b0;
    for (int unsigned p = 0; p < NPORTS; p++) begin
      automatic int unsigned port = p;
      fork
        stream_misses(port);
      join_none
    end
    repeat (MEM_RAMP) @(posedge clk);
    for (int m = 0; m < NMEM; m++) beats_start[m] = mem_r_beats[m];
    for (int p = 0; p < NPORTS; p++) rd_start[p] = r_beats[p];
    mem_peak_in_flight = 0;
    repeat (MEM_WINDOW) @(posedge clk);
    for (int m = 0; m < NMEM; m++) beats += mem_r_beats[m] - beats_start[m];
    for (int p = 0; p < NPORTS; p++) port_beats += r_beats[p] - rd_start[p];
    peak = mem_peak_in_flight;
    stream_stop = 1'b1;
    wait_idle();

    figure = real'(beats * BUS_BYTES) / MEM_WINDOW;
    requester = real'(port_beats * BUS_BYTES) / MEM_WINDOW;
    $display("miss stream: %0.1f B/cycle on the request ports", requester);
    $display("memory read bandwidth: %0.1f B/cycle on %0d memory port(s), peak %0d reads in flight, latency %0d (%s)",
             figure, NMEM, peak, mem_latency, make_target());

    // sanity only
    if (beats == 0) fail("no memory read data in the window");
    if (figure > NMEM * BUS_BYTES) fail($sformatf("%0.1f B/cycle exceeds the memory ports", figure));
    if (peak > NSLICES * MSHRS) fail($sformatf("%0d reads in flight exceeds the MSHRs", peak));
    if (total_misses() != mem_reads)
      fail($sformatf("%0d read misses in the trace against %0d memory reads", total_misses(), mem_reads));
  endtask

  // ISOLATION
  localparam int unsigned ISO_PART = 3;
  localparam logic [WAYS-1:0] ISO_WAYS = 16'h000F;
  localparam int unsigned ISO_SETS = 8;
  localparam int unsigned ISO_FIRST_SET = 16;
  localparam int unsigned ISO_SLICES = 2;
  localparam int unsigned ISO_PASSES = 6;  // hit passes after the warm pass
  localparam int unsigned ISO_LINES = ISO_SLICES * ISO_SETS * 4;
  localparam int unsigned AGGRESSOR_TAGS = 40;  // per set, against 12 ways

  typedef struct {
    longint unsigned trace_hits;
    longint unsigned trace_misses;
    longint unsigned evictions;
    logic [31:0] reg_hits;
    logic [31:0] reg_misses;
    logic [31:0] occupancy;
    longint unsigned aggressor_ops;
    longint unsigned aggressor_evictions;
  } iso_result_t;

  longint unsigned aggressor_ops;

  function automatic addr_t iso_line(int unsigned index);
    int unsigned slice = index / (ISO_SETS * 4);
    int unsigned set = ISO_FIRST_SET + (index / 4) % ISO_SETS;
    return line_addr(slice, set, 16'h0100 + index % 4);
  endfunction

  // Aggressor partition 4 + port thrashes the isolated sets half of the time and 2 MiB elsewhere otherwise
  task automatic aggressor(int unsigned port);
    int unsigned part = 4 + port;
    int unsigned id = 0;
    while (!stream_stop) begin
      addr_t addr;
      int unsigned choice = $urandom_range(0, 99);
      if (ar_queue[port].size() >= 4 || aw_queue[port].size() >= 4 ||
          rd_outstanding[port] + wr_outstanding[port] >= 24) begin
        @(posedge clk);
        continue;
      end
      if (choice < 50)
        addr = line_addr($urandom_range(0, ISO_SLICES - 1), ISO_FIRST_SET + $urandom_range(0, ISO_SETS - 1),
                         16'h0200 + 16'h0100 * port + $urandom_range(0, AGGRESSOR_TAGS - 1));
      else
        addr = 40'h00_8000_0000 + (addr_t'(port) << 24) + 64 * $urandom_range(0, 32767);
      if (choice % 3 == 0) write(port, addr, 64, id, part, $urandom_range(0, 1));
      else if (choice % 3 == 1) write(port, addr + 32 * $urandom_range(0, 1), 32, id, part);
      else read(port, addr, 64, id, part);
      id = (id + 1) % 16;
      aggressor_ops++;
    end
  endtask

  task automatic isolation_run(bit with_aggressor, output iso_result_t result);
    reset_block();

    for (int unsigned part = 0; part < PARTS; part++) slc_part_set(part, part == ISO_PART ? ISO_WAYS : ~ISO_WAYS);
    slc_commit();

    aggressor_ops = 0;
    stream_stop = 1'b0;
    if (with_aggressor)
      for (int unsigned p = 1; p < NPORTS; p++) begin
        automatic int unsigned port = p;
        fork
          aggressor(port);
        join_none
      end
    if (with_aggressor) repeat (500) @(posedge clk);

    // warm pass, then hit passes
    for (int unsigned line = 0; line < ISO_LINES; line++) read(0, iso_line(line), 64, line % 4, ISO_PART);
    wait_port_idle(0);
    wait_installs(ISO_LINES, ISO_PART);
    for (int unsigned pass = 0; pass < ISO_PASSES; pass++) begin
      for (int unsigned line = 0; line < ISO_LINES; line++) begin
        while (ar_queue[0].size() >= 4) @(posedge clk);
        read(0, iso_line(line), 64, line % 4, ISO_PART);
      end
      wait_port_idle(0);
    end

    stream_stop = 1'b1;
    wait_idle();
    repeat (16) @(posedge clk);

    result.trace_hits = rd_hits[ISO_PART];
    result.trace_misses = rd_misses[ISO_PART];
    result.evictions = evictions[ISO_PART];
    result.aggressor_ops = aggressor_ops;
    result.aggressor_evictions = 0;
    for (int unsigned part = 0; part < PARTS; part++)
      if (part != ISO_PART) result.aggressor_evictions += evictions[part];
    apb_read(REG_RD_HITS + 12'(4 * ISO_PART), result.reg_hits);
    apb_read(REG_RD_MISSES + 12'(4 * ISO_PART), result.reg_misses);
    apb_read(REG_OCCUPANCY + 12'(4 * ISO_PART), result.occupancy);
  endtask

  function automatic void show_run(string name, iso_result_t result);
    $display("partition %0d %s: trace %0d hits, %0d misses, %0d evictions; RD_HITS %0d, RD_MISSES %0d, OCCUPANCY %0d",
             ISO_PART, name, result.trace_hits, result.trace_misses, result.evictions, result.reg_hits,
             result.reg_misses, result.occupancy);
    if (result.aggressor_ops != 0)
      $display("aggressors: %0d ops, %0d evictions of their own lines", result.aggressor_ops,
               result.aggressor_evictions);
  endfunction

  task automatic test_isolation();
    iso_result_t alone, shared;
    longint unsigned expected_hits = ISO_PASSES * ISO_LINES;

    isolation_run(1'b0, alone);
    isolation_run(1'b1, shared);

    show_run("alone", alone);
    show_run("with aggressors", shared);
    $display("isolation: partition %0d hits %0d alone and %0d with aggressors, %0d evictions, expected %0d and none (%s)",
             ISO_PART, alone.trace_hits, shared.trace_hits, alone.evictions + shared.evictions, expected_hits,
             make_target());

    // aggressors must have thrashed
    if (shared.aggressor_ops < 1000 || shared.aggressor_evictions < 100)
      fail($sformatf("aggressors ran %0d ops and evicted %0d lines, too few", shared.aggressor_ops,
                     shared.aggressor_evictions));
    if (shared.trace_hits != alone.trace_hits)
      fail($sformatf("hit count differs: %0d alone, %0d with aggressors", alone.trace_hits, shared.trace_hits));
    if (shared.reg_hits != alone.reg_hits)
      fail($sformatf("RD_HITS differs: %0d alone, %0d with aggressors", alone.reg_hits, shared.reg_hits));
    if (alone.evictions != 0 || shared.evictions != 0)
      fail($sformatf("lines of partition %0d evicted: %0d alone, %0d with aggressors", ISO_PART, alone.evictions,
                     shared.evictions));
    for (int run = 0; run < 2; run++) begin
      iso_result_t result = run ? shared : alone;
      string name = run ? "with aggressors" : "alone";
      if (result.trace_hits != expected_hits || result.trace_misses != ISO_LINES)
        fail($sformatf("%s: %0d hits and %0d misses in the trace, expected %0d and %0d", name, result.trace_hits,
                       result.trace_misses, expected_hits, ISO_LINES));
      if (result.reg_hits != result.trace_hits || result.reg_misses != result.trace_misses)
        fail($sformatf("%s: RD_HITS %0d and RD_MISSES %0d disagree with the trace", name, result.reg_hits,
                       result.reg_misses));
      if (result.occupancy != ISO_LINES)
        fail($sformatf("%s: OCCUPANCY%0d is %0d, expected %0d", name, ISO_PART, result.occupancy, ISO_LINES));
    end
  endtask

  // MAIN
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "read_bw";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("perf test %s, variant %s, seed %0d", test_name, variant_name, seed);

    clear_state();
    if (test_name != "isolation") reset_block();
    case (test_name)
      "read_bw": test_read_bw();
      "latency": test_latency();
      "mem_bw": test_mem_bw();
      "isolation": test_isolation();
      default: fail($sformatf("unknown test %s", test_name));
    endcase
    finish();
  end

  // WATCHDOG
  longint unsigned total_cycles = 0;
  int unsigned watchdog_limit = 60000;

  initial if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 60000;

  always @(posedge clk) begin
    total_cycles++;
    if (total_cycles > watchdog_limit) begin
      $display("ERROR: watchdog expired after %0d cycles", watchdog_limit);
      $display("RESULT: FAIL (watchdog)");
      $fatal(1, "watchdog");
    end
  end

endmodule
