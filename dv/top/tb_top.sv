module tb_top;
  import slc_pkg::*;
  import tb_pkg::*;
  import tb_model_pkg::*;
  import tb_trace_pkg::*;

  // REGISTER OFFSETS
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CONFIG = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_COMMIT = 12'h00C;
  localparam logic [11:0] REG_VERSION = 12'h010;
  localparam logic [11:0] REG_PART_CFG = 12'h100;
  localparam logic [11:0] REG_OCCUPANCY = 12'h200;
  localparam logic [11:0] REG_RD_HITS = 12'h240;
  localparam logic [11:0] REG_RD_MISSES = 12'h280;

  logic clk = 0;
  logic rst_n = 1;

  always #1 clk = ~clk;
  always @(negedge clk) cycle++;

  // Assertions start after the first clock edge. In two-state simulation the
  // reset stages power up at random values, and a stage whose parent starts
  // low sees no falling edge, so only the first clock edge clears it.
  initial begin
    $assertoff;
    @(posedge clk);
    @(negedge clk);
    $asserton;
  end

  // REQUEST PORTS
  logic [NPORTS-1:0]           s_awvalid;
  logic [NPORTS-1:0]           s_awready;
  logic [NPORTS-1:0][5:0]      s_awid;
  logic [NPORTS-1:0][39:0]     s_awaddr;
  logic [NPORTS-1:0][7:0]      s_awlen;
  logic [NPORTS-1:0][2:0]      s_awsize;
  logic [NPORTS-1:0][1:0]      s_awburst;
  logic [NPORTS-1:0]           s_awlock;
  logic [NPORTS-1:0][5:0]      s_awuser;
  logic [NPORTS-1:0]           s_wvalid;
  logic [NPORTS-1:0]           s_wready;
  logic [NPORTS-1:0][DATA_W-1:0] s_wdata;
  logic [NPORTS-1:0][BUS_BYTES-1:0] s_wstrb;
  logic [NPORTS-1:0]           s_wlast;
  logic [NPORTS-1:0][LANES-1:0] s_wuser;
  logic [NPORTS-1:0]           s_bvalid;
  logic [NPORTS-1:0]           s_bready;
  logic [NPORTS-1:0][5:0]      s_bid;
  logic [NPORTS-1:0][1:0]      s_bresp;
  logic [NPORTS-1:0]           s_arvalid;
  logic [NPORTS-1:0]           s_arready;
  logic [NPORTS-1:0][5:0]      s_arid;
  logic [NPORTS-1:0][39:0]     s_araddr;
  logic [NPORTS-1:0][7:0]      s_arlen;
  logic [NPORTS-1:0][2:0]      s_arsize;
  logic [NPORTS-1:0][1:0]      s_arburst;
  logic [NPORTS-1:0]           s_arlock;
  logic [NPORTS-1:0][5:0]      s_aruser;
  logic [NPORTS-1:0]           s_rvalid;
  logic [NPORTS-1:0]           s_rready;
  logic [NPORTS-1:0][5:0]      s_rid;
  logic [NPORTS-1:0][DATA_W-1:0] s_rdata;
  logic [NPORTS-1:0][1:0]      s_rresp;
  logic [NPORTS-1:0]           s_rlast;
  logic [NPORTS-1:0][LANES-1:0] s_ruser;
  logic [NPORTS-1:0][3:0]      s_cache;
  logic [NPORTS-1:0][2:0]      s_prot;
  logic [NPORTS-1:0][3:0]      s_qos;
  logic [NPORTS-1:0][3:0]      s_region;

  // MEMORY PORTS
  logic [NMEM-1:0]             m_awvalid;
  logic [NMEM-1:0]             m_awready;
  logic [NMEM-1:0][7:0]        m_awid;
  logic [NMEM-1:0][39:0]       m_awaddr;
  logic [NMEM-1:0][7:0]        m_awlen;
  logic [NMEM-1:0][2:0]        m_awsize;
  logic [NMEM-1:0][1:0]        m_awburst;
  logic [NMEM-1:0]             m_wvalid;
  logic [NMEM-1:0]             m_wready;
  logic [NMEM-1:0][DATA_W-1:0] m_wdata;
  logic [NMEM-1:0][BUS_BYTES-1:0] m_wstrb;
  logic [NMEM-1:0]             m_wlast;
  logic [NMEM-1:0][LANES-1:0]  m_wuser;
  logic [NMEM-1:0]             m_bvalid;
  logic [NMEM-1:0]             m_bready;
  logic [NMEM-1:0][7:0]        m_bid;
  logic [NMEM-1:0][1:0]        m_bresp;
  logic [NMEM-1:0]             m_arvalid;
  logic [NMEM-1:0]             m_arready;
  logic [NMEM-1:0][7:0]        m_arid;
  logic [NMEM-1:0][39:0]       m_araddr;
  logic [NMEM-1:0][7:0]        m_arlen;
  logic [NMEM-1:0][2:0]        m_arsize;
  logic [NMEM-1:0][1:0]        m_arburst;
  logic [NMEM-1:0]             m_rvalid;
  logic [NMEM-1:0]             m_rready;
  logic [NMEM-1:0][7:0]        m_rid;
  logic [NMEM-1:0][DATA_W-1:0] m_rdata;
  logic [NMEM-1:0][1:0]        m_rresp;
  logic [NMEM-1:0]             m_rlast;
  logic [NMEM-1:0][LANES-1:0]  m_ruser;

  // APB AND TRACE
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;
  trace_t [NSLICES-1:0] trace;

  slc_top #(
    .VARIANT(VARIANT)
  ) dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .s_awvalid_i(s_awvalid),
    .s_awready_o(s_awready),
    .s_awid_i(s_awid),
    .s_awaddr_i(s_awaddr),
    .s_awlen_i(s_awlen),
    .s_awsize_i(s_awsize),
    .s_awburst_i(s_awburst),
    .s_awlock_i(s_awlock),
    .s_awcache_i(s_cache),
    .s_awprot_i(s_prot),
    .s_awqos_i(s_qos),
    .s_awregion_i(s_region),
    .s_awuser_i(s_awuser),
    .s_wvalid_i(s_wvalid),
    .s_wready_o(s_wready),
    .s_wdata_i(s_wdata),
    .s_wstrb_i(s_wstrb),
    .s_wlast_i(s_wlast),
    .s_wuser_i(s_wuser),
    .s_bvalid_o(s_bvalid),
    .s_bready_i(s_bready),
    .s_bid_o(s_bid),
    .s_bresp_o(s_bresp),
    .s_arvalid_i(s_arvalid),
    .s_arready_o(s_arready),
    .s_arid_i(s_arid),
    .s_araddr_i(s_araddr),
    .s_arlen_i(s_arlen),
    .s_arsize_i(s_arsize),
    .s_arburst_i(s_arburst),
    .s_arlock_i(s_arlock),
    .s_arcache_i(s_cache),
    .s_arprot_i(s_prot),
    .s_arqos_i(s_qos),
    .s_arregion_i(s_region),
    .s_aruser_i(s_aruser),
    .s_rvalid_o(s_rvalid),
    .s_rready_i(s_rready),
    .s_rid_o(s_rid),
    .s_rdata_o(s_rdata),
    .s_rresp_o(s_rresp),
    .s_rlast_o(s_rlast),
    .s_ruser_o(s_ruser),
    .m_awvalid_o(m_awvalid),
    .m_awready_i(m_awready),
    .m_awid_o(m_awid),
    .m_awaddr_o(m_awaddr),
    .m_awlen_o(m_awlen),
    .m_awsize_o(m_awsize),
    .m_awburst_o(m_awburst),
    .m_wvalid_o(m_wvalid),
    .m_wready_i(m_wready),
    .m_wdata_o(m_wdata),
    .m_wstrb_o(m_wstrb),
    .m_wlast_o(m_wlast),
    .m_wuser_o(m_wuser),
    .m_bvalid_i(m_bvalid),
    .m_bready_o(m_bready),
    .m_bid_i(m_bid),
    .m_bresp_i(m_bresp),
    .m_arvalid_o(m_arvalid),
    .m_arready_i(m_arready),
    .m_arid_o(m_arid),
    .m_araddr_o(m_araddr),
    .m_arlen_o(m_arlen),
    .m_arsize_o(m_arsize),
    .m_arburst_o(m_arburst),
    .m_rvalid_i(m_rvalid),
    .m_rready_o(m_rready),
    .m_rid_i(m_rid),
    .m_rdata_i(m_rdata),
    .m_rresp_i(m_rresp),
    .m_rlast_i(m_rlast),
    .m_ruser_i(m_ruser),
    .apb_psel_i(psel),
    .apb_penable_i(penable),
    .apb_pwrite_i(pwrite),
    .apb_paddr_i(paddr),
    .apb_pwdata_i(pwdata),
    .apb_pstrb_i(pstrb),
    .apb_pprot_i(3'b000),
    .apb_prdata_o(prdata),
    .apb_pready_o(pready),
    .apb_pslverr_o(pslverr),
    .irq_o(irq)
  );

  // Each slice's tag pipeline carries a bound commit monitor (tb_commit_mon.sv).
  for (genvar slice = 0; slice < NSLICES; slice++) begin : gen_trace
    assign trace[slice] = dut.g_slice[slice].u_slice.u_tagpipe.u_commit_mon.record;
  end

  for (genvar port = 0; port < NPORTS; port++) begin : gen_port
    tb_requester #(
      .PORT(port)
    ) u_requester (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(s_awvalid[port]),
      .awready(s_awready[port]),
      .awid(s_awid[port]),
      .awaddr(s_awaddr[port]),
      .awlen(s_awlen[port]),
      .awsize(s_awsize[port]),
      .awburst(s_awburst[port]),
      .awlock(s_awlock[port]),
      .awuser(s_awuser[port]),
      .wvalid(s_wvalid[port]),
      .wready(s_wready[port]),
      .wdata(s_wdata[port]),
      .wstrb(s_wstrb[port]),
      .wlast(s_wlast[port]),
      .wuser(s_wuser[port]),
      .bvalid(s_bvalid[port]),
      .bready(s_bready[port]),
      .bid(s_bid[port]),
      .bresp(s_bresp[port]),
      .arvalid(s_arvalid[port]),
      .arready(s_arready[port]),
      .arid(s_arid[port]),
      .araddr(s_araddr[port]),
      .arlen(s_arlen[port]),
      .arsize(s_arsize[port]),
      .arburst(s_arburst[port]),
      .arlock(s_arlock[port]),
      .aruser(s_aruser[port]),
      .rvalid(s_rvalid[port]),
      .rready(s_rready[port]),
      .rid(s_rid[port]),
      .rdata(s_rdata[port]),
      .rresp(s_rresp[port]),
      .rlast(s_rlast[port]),
      .ruser(s_ruser[port])
    );
  end

  for (genvar mport = 0; mport < NMEM; mport++) begin : gen_mem
    tb_memory #(
      .MPORT(mport)
    ) u_memory (
      .clk(clk),
      .rst_n(rst_n),
      .awvalid(m_awvalid[mport]),
      .awready(m_awready[mport]),
      .awid(m_awid[mport]),
      .awaddr(m_awaddr[mport]),
      .awlen(m_awlen[mport]),
      .awsize(m_awsize[mport]),
      .awburst(m_awburst[mport]),
      .wvalid(m_wvalid[mport]),
      .wready(m_wready[mport]),
      .wdata(m_wdata[mport]),
      .wstrb(m_wstrb[mport]),
      .wlast(m_wlast[mport]),
      .wuser(m_wuser[mport]),
      .bvalid(m_bvalid[mport]),
      .bready(m_bready[mport]),
      .bid(m_bid[mport]),
      .bresp(m_bresp[mport]),
      .arvalid(m_arvalid[mport]),
      .arready(m_arready[mport]),
      .arid(m_arid[mport]),
      .araddr(m_araddr[mport]),
      .arlen(m_arlen[mport]),
      .arsize(m_arsize[mport]),
      .arburst(m_arburst[mport]),
      .rvalid(m_rvalid[mport]),
      .rready(m_rready[mport]),
      .rid(m_rid[mport]),
      .rdata(m_rdata[mport]),
      .rresp(m_rresp[mport]),
      .rlast(m_rlast[mport]),
      .ruser(m_ruser[mport])
    );
  end

  // Ignored request attributes change every cycle
  always @(posedge clk) begin
    for (int port = 0; port < NPORTS; port++) begin
      s_cache[port] <= 4'($urandom);
      s_prot[port] <= 3'($urandom);
      s_qos[port] <= 4'($urandom);
      s_region[port] <= 4'($urandom);
    end
  end

  // COMMIT TRACE
  longint trace_records;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int slice = 0; slice < NSLICES; slice++) begin
        if (trace[slice].valid) begin
          trace_records++;
          if (trace[slice].op inside {OP_READ, OP_WRITE}) last_progress = cycle;
          on_trace(trace[slice], slice);
        end
      end
    end
  end

  // WATCHDOG
  longint watchdog_limit = 400000;
  int hang_limit = 20000;

  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
      $display("RESULT: FAIL %s", test_name);
      $finish;
    end
    if (rst_n && (open_txns > 0 || mem_jobs > 0) && cycle - last_progress > hang_limit) begin
      tb_error($sformatf(
               "no progress for %0d cycles with %0d transactions and %0d memory jobs open",
               hang_limit,
               open_txns,
               mem_jobs
               ));
      $display("RESULT: FAIL %s", test_name);
      $finish;
    end
  end

  // APB DRIVER
  initial begin
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
  end

  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output bit slverr);
    @(posedge clk);
    psel <= 1;
    penable <= 0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? strb : 4'b0000;
    @(posedge clk);
    penable <= 1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    slverr = pslverr;
    psel <= 0;
    penable <= 0;
  endtask

  task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] unused;
    bit slverr;
    apb_access(1, addr, data, strb, unused, slverr);
    if (slverr) tb_error($sformatf("APB write of %03h answered PSLVERR", addr));
  endtask

  task automatic apb_read(logic [11:0] addr, output logic [31:0] data);
    bit slverr;
    apb_access(0, addr, '0, '0, data, slverr);
    if (slverr) tb_error($sformatf("APB read of %03h answered PSLVERR", addr));
  endtask

  // SOFTWARE TASKS
  task automatic slc_part_set(int part, logic [15:0] ways, int epoch_log2 = 12, bit decay = 0);
    apb_write(REG_PART_CFG + 12'(4 * part), {3'b000, 5'(epoch_log2), 7'b0, decay, ways});
    shadow_ways[part] = ways;
    shadow_part(part, decay, epoch_log2);
  endtask

  // The new tables hold from the cycle after the access phase
  task automatic slc_commit();
    apb_write(REG_COMMIT, 32'h1);
    commit_table(shadow_ways);
  endtask

  task automatic slc_occupancy(int part, output longint count);
    logic [31:0] data;
    apb_read(REG_OCCUPANCY + 12'(4 * part), data);
    count = longint'(data[17:0]);
  endtask

  task automatic slc_hits(int part, output longint count);
    logic [31:0] data;
    apb_read(REG_RD_HITS + 12'(4 * part), data);
    count = longint'(data);
  endtask

  task automatic slc_misses(int part, output longint count);
    logic [31:0] data;
    apb_read(REG_RD_MISSES + 12'(4 * part), data);
    count = longint'(data);
  endtask

  // Counters against the model, once traffic has stopped
  task automatic check_counters();
    for (int part = 0; part < 16; part++) begin
      longint occupancy;
      longint hit_count;
      longint miss_count;
      slc_occupancy(part, occupancy);
      slc_hits(part, hit_count);
      slc_misses(part, miss_count);
      if (occupancy != occ[part])
        tb_error($sformatf(
                 "OCCUPANCY%0d reads %0d, model holds %0d valid lines", part, occupancy, occ[part]
                 ));
      if (hit_count != (hits[part] & 64'hFFFFFFFF))
        tb_error($sformatf("RD_HITS%0d reads %0d, model counts %0d", part, hit_count, hits[part]));
      if (miss_count != (misses[part] & 64'hFFFFFFFF))
        tb_error($sformatf(
                 "RD_MISSES%0d reads %0d, model counts %0d", part, miss_count, misses[part]));
    end
  endtask

  // TRAFFIC HELPERS
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_txn(axi_txn t);
    while (!t.done) @(posedge clk);
  endtask

  task automatic run_txn(axi_txn t);
    submit(t);
    wait_txn(t);
  endtask

  task automatic wait_idle();
    while (open_txns > 0 || mem_jobs > 0) @(posedge clk);
    wait_cycles(20);
  endtask

  task automatic do_reset(int cycles = 16);
    rst_n <= 0;
    in_reset = 1;
    reset_model();
    mem_rd_busy.delete();
    mem_wr_busy.delete();
    wait_cycles(cycles);
    rst_n <= 1;
    in_reset = 0;
    last_progress = cycle;
  endtask

  task automatic wait_init();
    logic [31:0] status;
    int polls;
    polls = 0;
    do begin
      apb_read(REG_STATUS, status);
      polls++;
      if (polls > 1000) begin
        tb_error("STATUS.INIT_DONE never set");
        break;
      end
      wait_cycles(16);
    end while (!status[1]);
    if (!init_complete())
      tb_error("STATUS.INIT_DONE set before every slice traced its initialization");
  endtask

  bit test_go;
  bit test_finished;

  `define TB_TEST(NAME) \
  initial begin \
    wait (test_go); \
    if (test_name == `"NAME`") begin \
      test_``NAME(); \
      test_finished = 1; \
    end \
  end

  `include "tb_tests.svh"
  `include "tb_maint_tasks.svh"
  `include "tb_tests_decay.svh"
  `include "tb_tests_maint.svh"
  `include "tb_tests_stress.svh"
  `include "tb_tests_closure.svh"
  `include "tb_tests_queue.svh"
  `include "tb_tests_reset.svh"
  `include "tb_tests_flush.svh"
  `include "tb_tests_boundary.svh"
  `include "tb_tests_perf.svh"

  `undef TB_TEST

  function automatic bit has_test(string name);
    string word;
    string names;
    names = {TEST_NAMES, " ", DECAY_TEST_NAMES, " ", MAINT_TEST_NAMES, " ", STRESS_TEST_NAMES, " ", CLOSURE_TEST_NAMES, " ", QUEUE_TEST_NAMES, " ", RESET_TEST_NAMES, " ", FLUSH_TEST_NAMES, " ", BOUNDARY_TEST_NAMES, " ", PERF_TEST_NAMES};
    word = "";
    for (int i = 0; i <= names.len(); i++) begin
      if (i == names.len() || names[i] == " ") begin
        if (word != "" && word == name) return 1;
        word = "";
      end else begin
        word = {word, names.substr(i, i)};
      end
    end
    return 0;
  endfunction

  initial begin
    string name;
    int unsigned value;
    if ($value$plusargs("seed=%d", value)) seed = value;
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    test_name = name;
    void'($urandom(seed));
    last_progress = 0;
    do_reset();
    if (!has_test(name)) begin
      tb_error($sformatf("unknown test %s", name));
    end else begin
      test_go = 1;
      wait (test_finished);
    end
    wait_idle();
    check_drained();
    print_outcomes();
    if (errors == 0)
      $display(
        "RESULT: PASS %s seed %0d, %0d cycles, %0d trace records", name, seed, cycle, trace_records
      );
    else $display("RESULT: FAIL %s seed %0d, %0d errors", name, seed, errors);
    $finish;
  end

endmodule
