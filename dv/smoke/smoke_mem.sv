// AXI4 memory model of the smoke testbench: fixed latency, always ready, in-order responses.
module smoke_mem
  import slc_pkg::*;
  import smoke_pkg::*;
#(
  parameter int unsigned LATENCY = 20
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  awvalid_i,
  output logic                  awready_o,
  input  logic [M_ID_W-1:0]     awid_i,
  input  logic [PA_W-1:0]       awaddr_i,
  input  logic [AXLEN_W-1:0]    awlen_i,
  input  logic [AXSIZE_W-1:0]   awsize_i,
  input  logic [1:0]            awburst_i,
  input  logic                  wvalid_i,
  output logic                  wready_o,
  input  logic [DATA_W-1:0]     wdata_i,
  input  logic [BUS_BYTES-1:0]  wstrb_i,
  input  logic                  wlast_i,
  input  logic [LANES-1:0]      wuser_i,
  output logic                  bvalid_o,
  input  logic                  bready_i,
  output logic [M_ID_W-1:0]     bid_o,
  output logic [1:0]            bresp_o,
  input  logic                  arvalid_i,
  output logic                  arready_o,
  input  logic [M_ID_W-1:0]     arid_i,
  input  logic [PA_W-1:0]       araddr_i,
  input  logic [AXLEN_W-1:0]    arlen_i,
  input  logic [AXSIZE_W-1:0]   arsize_i,
  input  logic [1:0]            arburst_i,
  output logic                  rvalid_o,
  input  logic                  rready_i,
  output logic [M_ID_W-1:0]     rid_o,
  output logic [DATA_W-1:0]     rdata_o,
  output logic [1:0]            rresp_o,
  output logic                  rlast_o,
  output logic [LANES-1:0]      ruser_o
);

  typedef struct {
    logic [M_ID_W-1:0] id;
    addr_t             addr;
    int unsigned       len;
    int unsigned       size;
    axi_burst_e        kind;
    longint unsigned   due;
  } request_t;

  request_t reads[$];
  request_t writes[$];
  request_t acks[$];
  longint unsigned now;
  longint unsigned latency;

  initial begin
    if (!$value$plusargs("mem_latency=%d", latency)) latency = LATENCY;
  end
  int unsigned w_beat;
  int unsigned r_beat;

  assign awready_o = rst_ni;
  assign wready_o = rst_ni;
  assign arready_o = rst_ni;

  function automatic addr_t beat_addr(request_t request, int unsigned index);
    addr_t bytes = addr_t'(1) << request.size;
    addr_t total = bytes * addr_t'(request.len + 1);
    addr_t base = request.addr & ~(total - 1);
    if (request.kind == BURST_WRAP) begin
      return base + ((request.addr - base + addr_t'(index) * bytes) % total);
    end
    return (request.addr & ~(bytes - 1)) + addr_t'(index) * bytes;
  endfunction

  // REQUEST CAPTURE
  always @(negedge clk_i) begin
    now++;
    if (rst_ni && arvalid_i) begin
      request_t request;
      request.id = arid_i;
      request.addr = araddr_i;
      request.len = arlen_i;
      request.size = arsize_i;
      request.kind = axi_burst_e'(arburst_i);
      request.due = now + latency;
      if (araddr_i[5:0] % (1 << arsize_i) != 0) fail($sformatf("memory AR %010h not aligned", araddr_i));
      if ((araddr_i >> 6) != beat_addr(request, arlen_i) >> 6) fail($sformatf("memory AR %010h crosses a line", araddr_i));
      if ($test$plusargs("debug")) $display("memory AR id %h addr %010h len %0d", arid_i, araddr_i, arlen_i);
      mem_reads[line_addr_t'(araddr_i >> 6)]++;
      reads.push_back(request);
    end
    if (rst_ni && awvalid_i) begin
      request_t request;
      request.id = awid_i;
      request.addr = awaddr_i;
      request.len = awlen_i;
      request.size = awsize_i;
      request.kind = axi_burst_e'(awburst_i);
      request.due = 0;
      if ($test$plusargs("debug")) $display("memory AW id %h addr %010h len %0d", awid_i, awaddr_i, awlen_i);
      mem_writes[line_addr_t'(awaddr_i >> 6)]++;
      writes.push_back(request);
    end

    // Write data, applied at its handshake
    if (rst_ni && wvalid_i && writes.size() == 0) begin
      fail("memory W beat without its AW");
    end else if (rst_ni && wvalid_i) begin
      automatic addr_t addr = beat_addr(writes[0], w_beat);
      automatic addr_t bytes = addr_t'(1) << writes[0].size;
      for (addr_t byte_addr = addr; byte_addr < addr + bytes; byte_addr++) begin
        automatic int unsigned lane = int'(byte_addr % BUS_BYTES);
        if (wstrb_i[lane]) mem_image[byte_addr] = wdata_i[lane*8+:8];
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        automatic addr_t word = (addr & ~addr_t'(BUS_BYTES - 1)) / 8 + addr_t'(lane);
        if (wstrb_i[lane*8+:8] != '0 && wuser_i[lane]) mem_poison[word] = 1'b1;
        else if (wstrb_i[lane*8+:8] == '1) mem_poison[word] = 1'b0;
      end
      if (wlast_i != (w_beat == writes[0].len)) fail("memory WLAST out of place");
      if (wlast_i) begin
        automatic request_t done = writes.pop_front();
        done.due = now + latency;
        acks.push_back(done);
        w_beat = 0;
      end else begin
        w_beat++;
      end
    end

    // Response handshakes
    if (rst_ni && rvalid_o && rready_i) begin
      if (r_beat == reads[0].len) begin
        void'(reads.pop_front());
        r_beat = 0;
      end else begin
        r_beat++;
      end
    end
    if (rst_ni && bvalid_o && bready_i) void'(acks.pop_front());
  end

  // RESPONSES, driven a little after the clock edge
  always @(posedge clk_i) begin
    #1;
    if (!rst_ni) begin
      rvalid_o = 1'b0;
      bvalid_o = 1'b0;
      reads.delete();
      writes.delete();
      acks.delete();
      r_beat = 0;
      w_beat = 0;
    end else begin
      rvalid_o = 1'b0;
      if (reads.size() != 0 && reads[0].due <= now) begin
        automatic addr_t addr = beat_addr(reads[0], r_beat) & ~addr_t'(BUS_BYTES - 1);
        rvalid_o = 1'b1;
        rid_o = reads[0].id;
        rresp_o = RESP_OKAY;
        rlast_o = (r_beat == reads[0].len);
        for (int unsigned lane = 0; lane < BUS_BYTES; lane++) rdata_o[lane*8+:8] = mem_byte(addr + lane);
        for (int unsigned lane = 0; lane < LANES; lane++) ruser_o[lane] = mem_word_poisoned(addr + lane * 8);
        if ($test$plusargs("debug")) $display("memory R id %h addr %010h data %h", rid_o, addr, rdata_o);
      end
      bvalid_o = 1'b0;
      if (acks.size() != 0 && acks[0].due <= now) begin
        bvalid_o = 1'b1;
        bid_o = acks[0].id;
        bresp_o = RESP_OKAY;
      end
    end
  end

endmodule
