// Unit testbench of the request port against an AXI burst model and a crossbar model.
module tb_slc_port;

  import slc_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam int unsigned DataW = 128;
  localparam int unsigned SliceBits = 1;
`else
  localparam int unsigned DataW = 256;
  localparam int unsigned SliceBits = 3;
`endif
  localparam int unsigned StrbW = DataW / 8;
  localparam int unsigned LaneW = DataW / 64;
  localparam int unsigned BusBytes = StrbW;
  localparam int unsigned MaxSize = $clog2(StrbW);
  localparam int unsigned PortIndex = 1;
  localparam longint unsigned ReadBase = 64'h12_0000_0000;
  localparam longint unsigned WriteBase = 64'h56_0000_0000;
  localparam int unsigned Watchdog = 400000;

  // CLOCK AND RESET
  // Reset starts high and falls at time zero, so the reset stages see an edge
  // and clear before the first clock edge.
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic enable = 1'b0;
  always #5 clk = ~clk;

  // DUT SIGNALS
  logic                  awvalid;
  logic                  awready;
  logic [S_ID_W-1:0]     awid;
  logic [PA_W-1:0]       awaddr;
  logic [AXLEN_W-1:0]    awlen;
  logic [AXSIZE_W-1:0]   awsize;
  logic [1:0]            awburst;
  logic                  awlock;
  logic [AXUSER_W-1:0]   awuser;
  logic                  wvalid;
  logic                  wready;
  logic [DataW-1:0]      wdata;
  logic [StrbW-1:0]      wstrb;
  logic                  wlast;
  logic [LaneW-1:0]      wuser;
  logic                  bvalid;
  logic                  bready;
  logic [S_ID_W-1:0]     bid;
  logic [1:0]            bresp;
  logic                  arvalid;
  logic                  arready;
  logic [S_ID_W-1:0]     arid;
  logic [PA_W-1:0]       araddr;
  logic [AXLEN_W-1:0]    arlen;
  logic [AXSIZE_W-1:0]   arsize;
  logic [1:0]            arburst;
  logic                  arlock;
  logic [AXUSER_W-1:0]   aruser;
  logic                  rvalid;
  logic                  rready;
  logic [S_ID_W-1:0]     rid;
  logic [DataW-1:0]      rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic [LaneW-1:0]      ruser;
  logic                  rd_req_valid;
  logic                  rd_req_ready;
  rd_req_t               rd_req;
  logic [SLICE_W-1:0]    rd_req_slice;
  logic                  wr_valid;
  logic                  wr_ready;
  wr_beat_t              wr;
  logic [SLICE_W-1:0]    wr_slice;
  logic                  rsp_valid;
  rd_rsp_t               rsp;
  logic                  ack_valid;
  wr_ack_t               ack;

  slc_port #(
    .DATA_W     (DataW),
    .PORT_INDEX (PortIndex),
    .SLICE_BITS (SliceBits)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .enable_i       (enable),
    .awvalid_i      (awvalid),
    .awready_o      (awready),
    .awid_i         (awid),
    .awaddr_i       (awaddr),
    .awlen_i        (awlen),
    .awsize_i       (awsize),
    .awburst_i      (awburst),
    .awlock_i       (awlock),
    .awcache_i      (4'h3),
    .awprot_i       (3'h0),
    .awqos_i        (4'h0),
    .awregion_i     (4'h0),
    .awuser_i       (awuser),
    .wvalid_i       (wvalid),
    .wready_o       (wready),
    .wdata_i        (wdata),
    .wstrb_i        (wstrb),
    .wlast_i        (wlast),
    .wuser_i        (wuser),
    .bvalid_o       (bvalid),
    .bready_i       (bready),
    .bid_o          (bid),
    .bresp_o        (bresp),
    .arvalid_i      (arvalid),
    .arready_o      (arready),
    .arid_i         (arid),
    .araddr_i       (araddr),
    .arlen_i        (arlen),
    .arsize_i       (arsize),
    .arburst_i      (arburst),
    .arlock_i       (arlock),
    .arcache_i      (4'h3),
    .arprot_i       (3'h0),
    .arqos_i        (4'h0),
    .arregion_i     (4'h0),
    .aruser_i       (aruser),
    .rvalid_o       (rvalid),
    .rready_i       (rready),
    .rid_o          (rid),
    .rdata_o        (rdata),
    .rresp_o        (rresp),
    .rlast_o        (rlast),
    .ruser_o        (ruser),
    .rd_req_valid_o (rd_req_valid),
    .rd_req_ready_i (rd_req_ready),
    .rd_req_o       (rd_req),
    .rd_req_slice_o (rd_req_slice),
    .wr_valid_o     (wr_valid),
    .wr_ready_i     (wr_ready),
    .wr_o           (wr),
    .wr_slice_o     (wr_slice),
    .rd_rsp_valid_i (rsp_valid),
    .rd_rsp_i       (rsp),
    .wr_ack_valid_i (ack_valid),
    .wr_ack_i       (ack)
  );

  // TEST SETTINGS
  string       mode;
  bit          random_traffic;
  int unsigned seed;
  int unsigned ids;
  int          bursts;
  int          errors;
  longint      cycle;

  // backpressure in percent of cycles with ready or valid asserted
  int unsigned rready_pct;
  int unsigned bready_pct;
  int unsigned req_ready_pct;
  int unsigned wr_ready_pct;
  int unsigned ar_pct;
  int unsigned aw_pct;
  int unsigned w_pct;
  int unsigned max_delay;

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endfunction

  // MODEL FUNCTIONS
  function automatic logic [31:0] mix(longint unsigned value);
    longint unsigned x;
    x = value ^ (longint'(seed) << 40);
    x = x * 64'h9E37_79B9_7F4A_7C15;
    x = x ^ (x >> 29);
    x = x * 64'hBF58_476D_1CE4_E5B9;
    x = x ^ (x >> 32);
    return x[31:0];
  endfunction

  function automatic logic [7:0] read_byte(longint unsigned address);
    longint unsigned x;
    x = address * 64'hD6E8_FEB8_6659_FD93;
    return x[47:40] ^ address[7:0];
  endfunction

  // Slice of a line: low bits XOR the upper bits folded in groups
  function automatic int unsigned model_slice(longint unsigned line);
    int unsigned result;
    result = 0;
    for (int unsigned bit_index = 0; bit_index < LA_W; bit_index++) begin
      if (line[bit_index]) result ^= 1 << (bit_index % SliceBits);
    end
    return result;
  endfunction

  // read error code of a line: 0 none, else SLVERR or DECERR
  function automatic axi_resp_e read_error(longint unsigned line, int id);
    logic [31:0] h;
    h = mix(line * 131 + longint'(id));
    if (h[5:0] == 6'd0) return RESP_DECERR;
    if (h[5:0] <= 6'd2) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic logic [3:0] read_poison(longint unsigned line, int beat, int id);
    logic [31:0] h;
    h = mix(line * 7 + longint'(beat) * 3 + longint'(id) * 1000003 + 64'h55);
    if (h[4:0] != 5'd0) return 4'd0;
    return (h[11:8] == 4'd0) ? 4'd1 : h[11:8];
  endfunction

  function automatic axi_resp_e write_code(longint unsigned line, int id, bit excl);
    logic [31:0] h;
    h = mix(line * 31 + longint'(id) + 64'h777);
    if (excl) return h[8] ? RESP_EXOKAY : RESP_OKAY;
    if (h[5:0] == 6'd0) return RESP_DECERR;
    if (h[5:0] <= 6'd2) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  function automatic int rank(axi_resp_e resp);
    case (resp)
      RESP_EXOKAY: return 0;
      RESP_OKAY:   return 1;
      RESP_SLVERR: return 2;
      default:     return 3;
    endcase
  endfunction

  // AXI exclusive rules, with the one-line limit of this design
  function automatic bit excl_ok(bit lock, longint unsigned address, int len, int size, int burst);
    int total;
    total = (len + 1) << size;
    if (!lock) return 0;
    if (len > 15) return 0;
    if (((len + 1) & len) != 0) return 0;
    if (total > 64) return 0;
    if ((address % total) != 0) return 0;
    if (burst == 0) return 0;
    return 1;
  endfunction

  // BURSTS
  class burst_c;
    bit              write;
    int              index;
    int              id;
    longint unsigned address;
    int              len;
    int              size;
    int              burst;
    bit              lock;
    bit              excl;
    int              user;
    longint unsigned transfer[$];  // transfer addresses per the AXI rules
    // write data
    logic [DataW-1:0] data[$];
    logic [StrbW-1:0] strb[$];
    logic [LaneW-1:0] poison[$];
    // progress
    int              next;
    bit              w_done;
    axi_resp_e       b_code;
  endclass

  class op_c;
    longint unsigned line;
    logic [1:0]      mask;
    bit              crit;
    int              id;
    bit              excl;
    int              part;
    int              hint;
    int              first;  // first transfer
    int              count;
  endclass

  function automatic void make_transfers(burst_c burst);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned total;
    longint unsigned boundary;
    longint unsigned address;
    bytes   = 1 << burst.size;
    aligned = (burst.address / bytes) * bytes;
    total   = bytes * (burst.len + 1);
    boundary = (burst.address / total) * total;
    burst.transfer.delete();
    for (int n = 0; n <= burst.len; n++) begin
      case (burst.burst)
        0: address = burst.address;
        1: address = (n == 0) ? burst.address : aligned + n * bytes;
        default: begin
          address = burst.address + n * bytes;
          if (address >= boundary + total) address -= total;
        end
      endcase
      burst.transfer.push_back(address);
    end
  endfunction

  // bytes of transfer n as bus lanes
  function automatic logic [StrbW-1:0] transfer_lanes(burst_c burst, int n);
    longint unsigned bytes;
    longint unsigned low;
    longint unsigned high;
    logic [StrbW-1:0] lanes;
    bytes = 1 << burst.size;
    low   = burst.transfer[n];
    high  = (burst.transfer[n] / bytes) * bytes + bytes - 1;
    lanes = '0;
    for (longint unsigned address = low; address <= high; address++) begin
      lanes[address%BusBytes] = 1'b1;
    end
    return lanes;
  endfunction

  // Line ops of a burst: consecutive transfers on one line, one op per FIXED transfer, and for
  // writes a new op where a wrap inside the line returns to its base.
  function automatic void make_ops(burst_c burst, ref op_c ops[$]);
    op_c op;
    ops.delete();
    for (int n = 0; n <= burst.len; n++) begin
      longint unsigned line;
      bit              start;
      line  = burst.transfer[n] >> 6;
      start = (n == 0) || (burst.burst == 0) || (line != ops[$].line) ||
              (burst.write && burst.transfer[n] < burst.transfer[n-1]);
      if (start) begin
        op = new;
        op.line  = line;
        op.mask  = 2'b00;
        op.crit  = burst.transfer[n][5];
        op.id    = burst.id;
        op.excl  = burst.excl;
        op.part  = burst.user & 15;
        op.hint  = ((burst.user >> 4) == 3) ? 0 : (burst.user >> 4);
        op.first = n;
        op.count = 0;
        ops.push_back(op);
      end
      ops[$].count++;
      if (!burst.write) begin
        ops[$].mask[burst.transfer[n][5]] = 1'b1;
      end else begin
        for (int lane = 0; lane < StrbW; lane++) begin
          if (burst.strb[n][lane]) begin
            longint unsigned address;
            address = (burst.transfer[n] / BusBytes) * BusBytes + lane;
            ops[$].mask[address[5]] = 1'b1;
          end
        end
      end
    end
    foreach (ops[index]) begin
      if (ops[index].mask == 2'b00) ops[index].mask[ops[index].crit] = 1'b1;
    end
  endfunction

  function automatic int max_len_incr(longint unsigned address, int size);
    longint unsigned aligned;
    longint unsigned room;
    aligned = address & ~((64'd1 << size) - 1);
    room    = (4096 - (aligned % 4096)) >> size;
    return (room > 256) ? 255 : int'(room) - 1;
  endfunction

  int burst_count;

  function automatic burst_c random_burst(bit write);
    burst_c burst;
    int     pick;
    burst = new;
    burst.write = write;
    burst.index = burst_count++;
    burst.id    = ($urandom % 4 == 0) ? ($urandom % 64) : ($urandom % ids);
    burst.user  = $urandom % 64;
    burst.lock  = 0;
    pick = $urandom % 100;
    burst.size = ($urandom % 2) ? MaxSize : ($urandom % (MaxSize + 1));
    if (write) begin
      burst.address = WriteBase + (longint'(burst.id) << 20) + ($urandom % (1 << 16));
    end else begin
      burst.address = ReadBase + ({$urandom, $urandom} % (64'd1 << 30));
    end
    if (pick < 50) begin
      burst.burst = 1;
      case ($urandom % 4)
        0: burst.len = $urandom % 256;
        1: burst.len = $urandom % 16;
        default: burst.len = $urandom % 4;
      endcase
      if (burst.len > max_len_incr(burst.address, burst.size)) begin
        burst.len = max_len_incr(burst.address, burst.size);
      end
    end else if (pick < 75) begin
      burst.burst = 2;
      burst.len = (2 << ($urandom % 4)) - 1;
      burst.address = burst.address & ~((64'd1 << burst.size) - 1);
    end else if (pick < 87) begin
      burst.burst = 0;
      burst.len = $urandom % 16;
    end else begin
      // exclusive, mostly within the rules
      burst.lock  = 1;
      burst.burst = ($urandom % 4 == 0) ? 2 : ($urandom % 5 == 0) ? 0 : 1;
      burst.len   = (1 << ($urandom % 5)) - 1;
      burst.size  = $urandom % (MaxSize + 1);
      while (((burst.len + 1) << burst.size) > 128) burst.size--;
      if (burst.burst == 2 && burst.len == 0) burst.burst = 1;
      if ($urandom % 4 != 0) begin
        burst.address = burst.address & ~longint'(((burst.len + 1) << burst.size) - 1);
      end else begin
        burst.address = burst.address & ~((64'd1 << burst.size) - 1);
      end
      if (burst.burst == 1 && burst.len > max_len_incr(burst.address, burst.size)) begin
        burst.len = 0;
      end
    end
    burst.excl = excl_ok(burst.lock, burst.address, burst.len, burst.size, burst.burst);
    make_transfers(burst);
    return burst;
  endfunction

  // WRITE DATA AND REFERENCE MEMORY
  logic [7:0] ref_mem[longint unsigned];
  bit         ref_poison[longint unsigned];   // known poison state per 64-bit word
  logic [7:0] model_mem[longint unsigned];
  bit         model_poison[longint unsigned];

  function automatic void make_write_data(burst_c burst);
    for (int n = 0; n <= burst.len; n++) begin
      logic [StrbW-1:0] lanes;
      logic [StrbW-1:0] strb;
      logic [DataW-1:0] data;
      logic [LaneW-1:0] poison;
      lanes = transfer_lanes(burst, n);
      strb  = lanes;
      if ($urandom % 4 == 0) begin
        for (int lane = 0; lane < StrbW; lane++) begin
          if ($urandom % 3 == 0) strb[lane] = 1'b0;
        end
      end
      if ($urandom % 64 == 0) strb = '0;
      for (int word = 0; word < DataW / 32; word++) data[word*32+:32] = $urandom;
      poison = '0;
      if ($urandom % 16 == 0) poison = LaneW'($urandom);
      burst.data.push_back(data);
      burst.strb.push_back(strb);
      burst.poison.push_back(poison);
    end
  endfunction

  // Writes of a burst land in transfer order. A word is known clean or poisoned only after a
  // transfer writes all eight of its bytes, or any byte of it with poison.
  function automatic void apply_reference(burst_c burst, bit performed);
    if (!performed) return;
    for (int n = 0; n <= burst.len; n++) begin
      longint unsigned base;
      base = (burst.transfer[n] / BusBytes) * BusBytes;
      for (int lane = 0; lane < StrbW; lane++) begin
        if (burst.strb[n][lane]) ref_mem[base+lane] = burst.data[n][lane*8+:8];
      end
      for (int word = 0; word < LaneW; word++) begin
        logic [7:0] bytes;
        bytes = burst.strb[n][word*8+:8];
        if (bytes == 8'hFF || (bytes != 0 && burst.poison[n][word])) begin
          ref_poison[(base>>3)+word] = burst.poison[n][word];
        end else if (bytes != 0) begin
          ref_poison.delete((base >> 3) + word);
        end
      end
    end
  endfunction

  // QUEUES
  burst_c ar_queue[$];
  burst_c aw_queue[$];
  burst_c w_queue[$];
  burst_c r_expect[64][$];
  burst_c b_expect[64][$];
  op_c    rd_ops[$];
  op_c    wr_ops[$];
  int     reads_left;
  int     writes_left;

  // crossbar and slice model state
  class pending_c;
    rd_req_t req;
    longint  due;
    int      sent;     // beats sent
  endclass

  class ack_c;
    int        slot;
    axi_resp_e resp;
    longint    due;
  endclass

  pending_c    pending[$];
  ack_c        acks[$];
  bit          rd_slot_busy[RB_SLOTS];
  bit          wr_slot_busy[WR_SLOTS];
  wr_beat_t    wr_first;
  bit          wr_open;
  logic [1:0]  wr_seen;
  logic [255:0] wr_data_line[2];
  logic [31:0]  wr_strb_line[2];
  logic [3:0]   wr_poison_line[2];
  bit           expect_wr_next;

  // latency and bandwidth probes
  longint ar_cycle;
  longint req_cycle;
  longint rsp_cycle;
  bit     first_r_seen;
  longint r_beats_window;
  longint aw_window;
  longint window_start;
  longint window_end;
  int     latency_worst;
  longint aw_cycle;
  bit     first_wr_seen;
  int     wr_latency_worst;

  task automatic check_rd_req(rd_req_t req, logic [SLICE_W-1:0] slice);
    op_c op;
    if (rd_ops.size() == 0) begin
      fail("read line op with none expected");
      return;
    end
    op = rd_ops.pop_front();
    if (req.line != op.line[LA_W-1:0] || req.beat_mask != op.mask || req.crit_beat != op.crit ||
        req.id != S_ID_W'(op.id) || req.excl != op.excl || req.part != PART_W'(op.part) ||
        req.hint != hint_e'(op.hint) || req.port != PORT_W'(PortIndex)) begin
      fail($sformatf(
           "read op line %h mask %b crit %0d id %0d excl %0d, expected line %h mask %b crit %0d id %0d excl %0d",
           req.line,
           req.beat_mask,
           req.crit_beat,
           req.id,
           req.excl,
           op.line,
           op.mask,
           op.crit,
           op.id,
           op.excl
           ));
    end
    if (int'(slice) != model_slice(op.line)) fail("read op slice");
    if (req.slot >= RB_SLOTS || rd_slot_busy[req.slot])
      fail($sformatf("read slot %0d reused", req.slot));
    else rd_slot_busy[req.slot] = 1;
  endtask

  function automatic rd_rsp_t make_rsp(pending_c entry);
    rd_rsp_t         beat;
    int              index;
    longint unsigned line;
    axi_resp_e       error;
    logic [3:0]      poison;
    line = entry.req.line;
    // critical beat first, then the other beat of the mask
    if (entry.sent == 0) index = entry.req.crit_beat;
    else index = !entry.req.crit_beat;
    beat.port = entry.req.port;
    beat.slot = entry.req.slot;
    beat.beat = index[0];
    beat.last = (entry.sent + 1 == $countones(entry.req.beat_mask));
    for (int offset = 0; offset < 32; offset++) begin
      beat.data[offset*8+:8] = read_byte({line, 6'b0} + longint'(index * 32 + offset));
    end
    error  = read_error(line, entry.req.id);
    poison = read_poison(line, index, entry.req.id);
    beat.poison = poison;
    if (error != RESP_OKAY) beat.resp = error;
    else if (poison != 0) beat.resp = RESP_SLVERR;
    else beat.resp = entry.req.excl ? RESP_EXOKAY : RESP_OKAY;
    return beat;
  endfunction

  task automatic check_r();
    burst_c          burst;
    int              n;
    logic [StrbW-1:0] lanes;
    longint unsigned base;
    longint unsigned line;
    int              beat;
    axi_resp_e       error;
    logic [3:0]      poison;
    logic [LaneW-1:0] user;
    axi_resp_e       code;
    if (r_expect[rid].size() == 0) begin
      fail($sformatf("R beat for id %0d with no read outstanding", rid));
      return;
    end
    burst = r_expect[rid][0];
    n     = burst.next;
    lanes = transfer_lanes(burst, n);
    base  = (burst.transfer[n] / BusBytes) * BusBytes;
    for (int lane = 0; lane < StrbW; lane++) begin
      if (lanes[lane] && rdata[lane*8+:8] !== read_byte(base + lane)) begin
        fail($sformatf("R data id %0d transfer %0d address %h lane %0d", rid, n, base + lane, lane
             ));
        break;
      end
    end
    line   = burst.transfer[n] >> 6;
    beat   = burst.transfer[n][5];
    error  = read_error(line, burst.id);
    poison = read_poison(line, beat, burst.id);
    user   = LaneW'(poison >> ((DataW == 128 && burst.transfer[n][4]) ? 2 : 0));
    if (error != RESP_OKAY) code = error;
    else if (poison != 0) code = RESP_SLVERR;
    else code = burst.excl ? RESP_EXOKAY : RESP_OKAY;
    if (rresp != code)
      fail($sformatf("RRESP %0d expected %0d id %0d transfer %0d", rresp, code, rid, n));
    if (ruser != user) fail($sformatf("RUSER %b expected %b", ruser, user));
    if (rlast != (n == burst.len))
      fail($sformatf("RLAST %0d on transfer %0d of %0d", rlast, n, burst.len));
    burst.next++;
    if (n == burst.len) begin
      void'(r_expect[rid].pop_front());
      reads_left--;
    end
  endtask

  task automatic finish_wr_op();
    op_c             op;
    axi_resp_e       code;
    ack_c            entry;
    bit              performed;
    longint unsigned base;
    if (wr_ops.size() == 0) begin
      fail("write line op with none expected");
      return;
    end
    op = wr_ops.pop_front();
    if (wr_first.hdr.line != op.line[LA_W-1:0] || wr_first.hdr.beat_mask != op.mask ||
        wr_first.hdr.id != S_ID_W'(op.id) || wr_first.hdr.excl != op.excl ||
        wr_first.hdr.part != PART_W'(op.part) || wr_first.hdr.hint != hint_e'(op.hint) ||
        wr_first.hdr.port != PORT_W'(PortIndex)) begin
      fail($sformatf(
           "write op line %h mask %b id %0d excl %0d, expected line %h mask %b id %0d excl %0d",
           wr_first.hdr.line,
           wr_first.hdr.beat_mask,
           wr_first.hdr.id,
           wr_first.hdr.excl,
           op.line,
           op.mask,
           op.id,
           op.excl
           ));
    end
    if (wr_seen != wr_first.hdr.beat_mask) fail("write op beats differ from its mask");
    if (wr_slot_busy[wr_first.hdr.slot]) fail("write slot reused");
    wr_slot_busy[wr_first.hdr.slot] = 1;
    code = write_code(op.line, op.id, op.excl);
    performed = !op.excl || (code == RESP_EXOKAY);
    base = op.line << 6;
    if (performed) begin
      for (int beat = 0; beat < 2; beat++) begin
        if (!wr_seen[beat]) continue;
        for (int offset = 0; offset < 32; offset++) begin
          if (wr_strb_line[beat][offset]) begin
            model_mem[base+beat*32+offset] = wr_data_line[beat][offset*8+:8];
          end
        end
        for (int word = 0; word < 4; word++) begin
          longint unsigned key;
          key = (base >> 3) + beat * 4 + word;
          if (wr_poison_line[beat][word]) model_poison[key] = 1;
          else if (wr_strb_line[beat][word*8+:8] == 8'hFF) model_poison[key] = 0;
        end
      end
    end
    entry = new;
    entry.slot = wr_first.hdr.slot;
    entry.resp = code;
    entry.due  = cycle + 1 + ($urandom % (max_delay + 1));
    acks.push_back(entry);
  endtask

  // AR, AW AND W DRIVE
  burst_c w_burst;
  int     w_index;

  task automatic drive_ar(burst_c burst);
    arvalid <= 1'b1;
    arid    <= S_ID_W'(burst.id);
    araddr  <= PA_W'(burst.address);
    arlen   <= AXLEN_W'(burst.len);
    arsize  <= AXSIZE_W'(burst.size);
    arburst <= 2'(burst.burst);
    arlock  <= burst.lock;
    aruser  <= AXUSER_W'(burst.user);
  endtask

  task automatic drive_aw(burst_c burst);
    awvalid <= 1'b1;
    awid    <= S_ID_W'(burst.id);
    awaddr  <= PA_W'(burst.address);
    awlen   <= AXLEN_W'(burst.len);
    awsize  <= AXSIZE_W'(burst.size);
    awburst <= 2'(burst.burst);
    awlock  <= burst.lock;
    awuser  <= AXUSER_W'(burst.user);
  endtask

  // Expected B code: worst of the line op codes, EXOKAY only for a kept exclusive
  function automatic axi_resp_e expected_b(burst_c burst);
    op_c       ops[$];
    axi_resp_e code;
    make_ops(burst, ops);
    code = burst.excl ? RESP_EXOKAY : RESP_OKAY;
    foreach (ops[index]) begin
      axi_resp_e op_code;
      op_code = write_code(ops[index].line, burst.id, burst.excl);
      if (rank(op_code) > rank(code)) code = op_code;
    end
    return code;
  endfunction

  bit     ar_hold;
  bit     aw_hold;
  bit     w_hold;
  longint last_progress;

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // handshakes while disabled
      if (!enable && ((arvalid && arready) || (awvalid && awready) || (wvalid && wready))) begin
        fail("handshake while the port is disabled");
      end

      // AR
      if (arvalid && arready) begin
        burst_c burst;
        op_c    ops[$];
        burst = ar_queue.pop_front();
        r_expect[burst.id].push_back(burst);
        make_ops(burst, ops);
        foreach (ops[index]) rd_ops.push_back(ops[index]);
        ar_cycle = cycle;
        ar_hold  = 0;
      end
      if (!(arvalid && !arready)) begin
        if (ar_queue.size() > 0 && !ar_hold && ($urandom % 100) < ar_pct) begin
          drive_ar(ar_queue[0]);
          ar_hold = 1;
        end else begin
          arvalid <= 1'b0;
        end
      end

      // AW
      if (awvalid && awready) begin
        burst_c burst;
        op_c    ops[$];
        burst = aw_queue.pop_front();
        make_ops(burst, ops);
        foreach (ops[index]) wr_ops.push_back(ops[index]);
        b_expect[burst.id].push_back(burst);
        aw_hold = 0;
        if (cycle >= window_start && cycle < window_end) aw_window++;
        aw_cycle = cycle;
      end
      if (!(awvalid && !awready)) begin
        if (aw_queue.size() > 0 && !aw_hold && ($urandom % 100) < aw_pct) begin
          drive_aw(aw_queue[0]);
          aw_hold = 1;
        end else begin
          awvalid <= 1'b0;
        end
      end

      // W (may run ahead of AW)
      if (wvalid && wready) begin
        if (wlast) begin
          w_burst.w_done = 1;
          void'(w_queue.pop_front());
          w_index = 0;
        end else begin
          w_index++;
        end
        w_hold = 0;
      end
      if (!(wvalid && !wready)) begin
        if (w_queue.size() > 0 && !w_hold && ($urandom % 100) < w_pct) begin
          w_burst = w_queue[0];
          wvalid <= 1'b1;
          wdata  <= w_burst.data[w_index];
          wstrb  <= w_burst.strb[w_index];
          wuser  <= w_burst.poison[w_index];
          wlast  <= (w_index == w_burst.len);
          w_hold = 1;
        end else begin
          wvalid <= 1'b0;
        end
      end

      // R
      if (rvalid && rready) begin
        if (!first_r_seen) begin
          first_r_seen = 1;
          if (mode == "latency") begin
            if (cycle - rsp_cycle != 1)
              fail($sformatf("response to R took %0d cycles", cycle - rsp_cycle));
            if (int'(cycle - ar_cycle) > latency_worst) latency_worst = int'(cycle - ar_cycle);
          end
        end
        if (cycle >= window_start && cycle < window_end) r_beats_window++;
        check_r();
        last_progress = cycle;
      end
      rready <= ($urandom % 100) < rready_pct;

      // B
      if (bvalid && bready) begin
        burst_c burst;
        if (b_expect[bid].size() == 0) begin
          fail($sformatf("B for id %0d with no write outstanding", bid));
        end else begin
          burst = b_expect[bid].pop_front();
          if (!burst.w_done) fail("B before the last W beat");
          if (bresp != burst.b_code) begin
            fail($sformatf(
                 "BRESP %0d expected %0d id %0d excl %0d", bresp, burst.b_code, bid, burst.excl));
          end
          writes_left--;
        end
        last_progress = cycle;
      end
      bready <= ($urandom % 100) < bready_pct;

      // READ LINE OPS
      if (rd_req_valid && rd_req_ready) begin
        pending_c entry;
        check_rd_req(rd_req, rd_req_slice);
        if (mode == "latency" && cycle - ar_cycle != 1)
          fail("line op did not leave one cycle after AR");
        entry = new;
        entry.req  = rd_req;
        entry.sent = 0;
        if (random_traffic) entry.due = cycle + 1 + ($urandom % (max_delay + 1));
        else entry.due = cycle + max_delay;
        if (random_traffic && $urandom % 50 == 0) entry.due += 200;
        pending.push_back(entry);
        req_cycle = cycle;
      end
      rd_req_ready <= ($urandom % 100) < req_ready_pct;

      // read responses, one beat per cycle, from any op that is due
      begin
        int choice;
        int candidates[$];
        candidates.delete();
        foreach (pending[index]) begin
          if (pending[index].due <= cycle) candidates.push_back(index);
        end
        if (candidates.size() > 0) begin
          rd_rsp_t beat;
          if (random_traffic) choice = candidates[$urandom%candidates.size()];
          else choice = candidates[0];
          beat = make_rsp(pending[choice]);
          rsp_valid <= 1'b1;
          rsp       <= beat;
          if (pending[choice].sent == 0) rsp_cycle = cycle + 1;
          pending[choice].sent++;
          if (beat.last) begin
            rd_slot_busy[beat.slot] = 0;
            pending.delete(choice);
          end
        end else begin
          rsp_valid <= 1'b0;
        end
      end

      // WRITE BEATS
      if (expect_wr_next && !wr_valid) fail("write op beats not on consecutive cycles");
      expect_wr_next = 0;
      if (wr_valid && wr_ready) begin
        if (!wr_open) begin
          wr_first = wr;
          wr_open  = 1;
          wr_seen  = '0;
          if (mode == "latency" && !first_wr_seen) begin
            first_wr_seen = 1;
            if (int'(cycle - aw_cycle) > wr_latency_worst)
              wr_latency_worst = int'(cycle - aw_cycle);
          end
        end else if (wr.hdr != wr_first.hdr) begin
          fail("write header changed inside an op");
        end
        if (!wr.hdr.beat_mask[wr.beat] || wr_seen[wr.beat] || (wr.beat == 0 && wr_seen[1])) begin
          fail("write beat out of order or outside its mask");
        end
        wr_seen[wr.beat] = 1'b1;
        wr_data_line[wr.beat]   = wr.data;
        wr_strb_line[wr.beat]   = wr.strb;
        wr_poison_line[wr.beat] = wr.poison;
        if (wr.last != (wr_seen == wr.hdr.beat_mask)) fail("write last flag");
        if (int'(wr_slice) != model_slice(wr.hdr.line)) fail("write op slice");
        if (wr.last) begin
          finish_wr_op();
          wr_open = 0;
        end else begin
          expect_wr_next = 1;
        end
      end
      wr_ready <= ($urandom % 100) < wr_ready_pct;

      // write acks, one per cycle
      begin
        int choice;
        choice = -1;
        foreach (acks[index]) begin
          if (acks[index].due <= cycle && (choice < 0 || $urandom % 2 == 0)) choice = index;
        end
        if (choice >= 0) begin
          ack_valid <= 1'b1;
          ack.port  <= PORT_W'(PortIndex);
          ack.slot  <= WR_SLOT_W'(acks[choice].slot);
          ack.resp  <= acks[choice].resp;
          wr_slot_busy[acks[choice].slot] = 0;
          acks.delete(choice);
        end else begin
          ack_valid <= 1'b0;
        end
      end
    end else begin
      arvalid      <= 1'b0;
      awvalid      <= 1'b0;
      wvalid       <= 1'b0;
      rready       <= 1'b0;
      bready       <= 1'b0;
      rd_req_ready <= 1'b0;
      wr_ready     <= 1'b0;
      rsp_valid    <= 1'b0;
      ack_valid    <= 1'b0;
    end
  end

  // FIRST CYCLE OUT OF RESET
  // Requests presented together with the release of rst_ni must wait for the
  // port's own leaf and then for the enable register behind it.
  localparam int unsigned ResetHold = 2;  // edges that refuse a request presented at the release

  bit watch_release;
  int ar_refused;
  int aw_refused;
  int w_refused;
  bit ar_taken;
  bit aw_taken;
  bit w_taken;

  always @(posedge clk) begin
    if (rst_n && watch_release) begin
      if (!ar_taken) begin
        if (!arvalid) fail("AR presented at the release was withdrawn");
        else if (arready) ar_taken = 1;
        else ar_refused++;
      end
      if (!aw_taken) begin
        if (!awvalid) fail("AW presented at the release was withdrawn");
        else if (awready) aw_taken = 1;
        else aw_refused++;
      end
      if (!w_taken) begin
        if (!wvalid) fail("W presented at the release was withdrawn");
        else if (wready) w_taken = 1;
        else w_refused++;
      end
      if (ar_taken && aw_taken && w_taken) watch_release = 0;
    end
  end

  // Reset in mid-traffic, then AR, AW and the first W beat presented in the
  // cycle in which rst_ni rises
  task automatic reset_with_access();
    repeat (300 + $urandom % 700) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    clear_state();
    for (int index = 0; index < 40; index++) begin
      queue_read(random_burst(0));
      queue_write(random_burst(1));
    end
    repeat (1 + $urandom % 4) @(posedge clk);
    @(negedge clk);
    rst_n <= 1'b1;
    drive_ar(ar_queue[0]);
    ar_hold = 1;
    drive_aw(aw_queue[0]);
    aw_hold = 1;
    w_burst = w_queue[0];
    w_index = 0;
    wvalid <= 1'b1;
    wdata  <= w_burst.data[0];
    wstrb  <= w_burst.strb[0];
    wuser  <= w_burst.poison[0];
    wlast  <= (w_burst.len == 0);
    w_hold = 1;
    ar_refused = 0;
    aw_refused = 0;
    w_refused = 0;
    ar_taken = 0;
    aw_taken = 0;
    w_taken = 0;
    watch_release = 1;
    wait (!watch_release);
    if (ar_refused != ResetHold || aw_refused != ResetHold)
      fail($sformatf(
           "AR refused at %0d edges and AW at %0d after the release, expected %0d",
           ar_refused,
           aw_refused,
           ResetHold
           ));
    if (w_refused < ResetHold)
      fail($sformatf("W taken after %0d edges, before the port left reset", w_refused));
  endtask

  // Everything in flight is dropped by a reset
  task automatic clear_state();
    ar_queue.delete();
    aw_queue.delete();
    w_queue.delete();
    foreach (r_expect[id]) r_expect[id].delete();
    foreach (b_expect[id]) b_expect[id].delete();
    rd_ops.delete();
    wr_ops.delete();
    pending.delete();
    acks.delete();
    foreach (rd_slot_busy[index]) rd_slot_busy[index] = 0;
    foreach (wr_slot_busy[index]) wr_slot_busy[index] = 0;
    ref_mem.delete();
    ref_poison.delete();
    model_mem.delete();
    model_poison.delete();
    reads_left = 0;
    writes_left = 0;
    wr_open = 0;
    expect_wr_next = 0;
    ar_hold = 0;
    aw_hold = 0;
    w_hold = 0;
    w_index = 0;
  endtask

  // STIMULUS
  task automatic queue_read(burst_c burst);
    ar_queue.push_back(burst);
    reads_left++;
  endtask

  task automatic queue_write(burst_c burst);
    make_write_data(burst);
    burst.b_code = expected_b(burst);
    apply_reference(burst, !burst.excl || burst.b_code == RESP_EXOKAY);
    aw_queue.push_back(burst);
    w_queue.push_back(burst);
    writes_left++;
  endtask

  task automatic compare_memory();
    int checked;
    checked = 0;
    foreach (ref_mem[address]) begin
      if (!model_mem.exists(address) || model_mem[address] !== ref_mem[address]) begin
        fail($sformatf(
             "memory byte %h: %h expected %h",
             address,
             model_mem.exists(
               address
             ) ? model_mem[address] : 8'hxx,
             ref_mem[address]
             ));
      end
      checked++;
    end
    foreach (ref_poison[word]) begin
      bit actual;
      actual = model_poison.exists(word) ? model_poison[word] : 1'b0;
      if (actual != ref_poison[word])
        fail($sformatf("poison of word %h: %0d expected %0d", word << 3, actual, ref_poison[word]));
    end
    $display("memory: %0d bytes and %0d poison words compared", checked, ref_poison.size());
  endtask

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 2000;
    if (!$value$plusargs("ids=%d", ids)) ids = 6;
    random_traffic = (mode == "random") || (mode == "reset") || (mode == "reset_access");
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    burst_count = 0;
    latency_worst = 0;
    wr_latency_worst = 0;
    window_start = 0;
    window_end = 0;
    r_beats_window = 0;
    aw_window = 0;
    rready_pct = 70;
    bready_pct = 70;
    req_ready_pct = 70;
    wr_ready_pct = 70;
    ar_pct = 60;
    aw_pct = 60;
    w_pct = 70;
    max_delay = 40;
    if ($value$plusargs("ready=%d", rready_pct)) begin
      bready_pct = rready_pct;
      req_ready_pct = rready_pct;
      wr_ready_pct = rready_pct;
    end
    if (!random_traffic) begin
      rready_pct = 100;
      bready_pct = 100;
      req_ready_pct = 100;
      wr_ready_pct = 100;
      ar_pct = 100;
      aw_pct = 100;
      w_pct = 100;
      max_delay = 10;
    end
    // acks in order and at once, so the burst table does not limit the AW rate
    if (mode == "aw_rate") max_delay = 0;
    arvalid = 0;
    awvalid = 0;
    wvalid = 0;
    rready = 0;
    bready = 0;
    rd_req_ready = 0;
    wr_ready = 0;
    rsp_valid = 0;
    ack_valid = 0;
    rsp = '0;
    ack = '0;
    reads_left = 0;
    writes_left = 0;
    wr_open = 0;
    expect_wr_next = 0;
    first_r_seen = 0;
    ar_hold = 0;
    aw_hold = 0;
    w_hold = 0;
    w_index = 0;
    watch_release = 0;
    foreach (rd_slot_busy[index]) rd_slot_busy[index] = 0;
    foreach (wr_slot_busy[index]) wr_slot_busy[index] = 0;

    $display("tb_slc_port: DATA_W %0d mode %s seed %0d", DataW, mode, seed);

    if (random_traffic) begin
      for (int index = 0; index < bursts; index++) begin
        if ($urandom % 2) queue_read(random_burst(0));
        else queue_write(random_burst(1));
      end
    end else if (mode == "bw") begin
      for (int index = 0; index < bursts; index++) begin
        burst_c burst;
        burst = new;
        burst.write   = 0;
        burst.index   = burst_count++;
        burst.id      = index % 8;
        burst.user    = 0;
        burst.address = ReadBase + longint'(index) * 64;
        burst.size    = MaxSize;
        burst.len     = 64 / BusBytes - 1;
        burst.burst   = 1;
        make_transfers(burst);
        queue_read(burst);
      end
    end else if (mode == "aw_rate") begin
      for (int index = 0; index < bursts; index++) begin
        burst_c burst;
        burst = new;
        burst.write   = 1;
        burst.index   = burst_count++;
        burst.id      = index % 8;
        burst.user    = 0;
        burst.address = WriteBase + longint'(index) * BusBytes;
        burst.size    = MaxSize;
        burst.len     = 0;
        burst.burst   = 1;
        make_transfers(burst);
        queue_write(burst);
      end
    end

    // reset, then a disabled stretch with requests already waiting
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20 + $urandom % 20) @(posedge clk);
    enable <= 1'b1;

    if (mode == "latency") begin
      for (int index = 0; index < 32; index++) begin
        burst_c burst;
        burst = new;
        burst.write   = 0;
        burst.index   = burst_count++;
        burst.id      = index % 4;
        burst.user    = 0;
        burst.address = ReadBase + longint'($urandom % 4096) * 64 + ((index % 2) ? 32 : 0);
        burst.size    = MaxSize;
        burst.len     = 64 / BusBytes - 1;
        burst.burst   = 2;
        make_transfers(burst);
        first_r_seen = 0;
        queue_read(burst);
        wait (reads_left == 0);
        repeat (5) @(posedge clk);
      end

      // single-line writes with their W beats offered before AW
      for (int index = 0; index < 8; index++) begin
        burst_c burst;
        burst = new;
        burst.write   = 1;
        burst.index   = burst_count++;
        burst.id      = index % 4;
        burst.user    = 0;
        burst.address = WriteBase + longint'($urandom % 4096) * 64;
        burst.size    = MaxSize;
        burst.len     = 64 / BusBytes - 1;
        burst.burst   = 1;
        make_transfers(burst);
        first_wr_seen = 0;
        queue_write(burst);
        wait (writes_left == 0);
        repeat (5) @(posedge clk);
      end
    end

    // reset in mid-traffic, then a second run that starts in the first cycle out of reset
    if (mode == "reset") begin
      repeat (1000 + $urandom % 2000) @(posedge clk);
      $display("reset at cycle %0d with %0d reads and %0d writes outstanding", cycle, reads_left,
               writes_left);
      rst_n <= 1'b0;
      @(posedge clk);
      clear_state();
      for (int index = 0; index < bursts; index++) begin
        if ($urandom % 2) queue_read(random_burst(0));
        else queue_write(random_burst(1));
      end
      repeat (1 + $urandom % 4) @(posedge clk);
      rst_n <= 1'b1;
    end

    if (mode == "reset_access") begin
      for (int round = 0; round < 8; round++) reset_with_access();
    end

    if (mode == "bw" || mode == "aw_rate") begin
      window_start = 200;
      window_end   = 200 + 2000;
    end

    last_progress = 0;
    while ((reads_left > 0 || writes_left > 0) && cycle < Watchdog) begin
      @(posedge clk);
      if (cycle - last_progress > 20000) begin
        fail($sformatf("no progress: %0d reads and %0d writes left", reads_left, writes_left));
        break;
      end
    end
    if (cycle >= Watchdog) fail("watchdog expired");
    repeat (50) @(posedge clk);

    if (rd_ops.size() != 0 || wr_ops.size() != 0) fail("line ops expected but never sent");
    if (pending.size() != 0 || acks.size() != 0) fail("crossbar model still busy");
    if (random_traffic) compare_memory();
    if (mode == "latency") begin
      $display("latency: worst AR to first R %0d cycles with %0d cycles in the crossbar model",
               latency_worst, max_delay);
      if (latency_worst > 16) fail("read-hit latency over 16 cycles");
      $display("latency: worst AW to the first beat of its write op %0d cycles", wr_latency_worst);
    end
    if (mode == "bw") begin
      real rate;
      rate = real'(r_beats_window) / real'(window_end - window_start);
      $display("bandwidth: %0.3f R beats per cycle (%0.1f B per cycle)", rate, rate * BusBytes);
      if (rate < 0.9) fail("read bandwidth below 90% of the port");
    end
    if (mode == "aw_rate") begin
      real rate;
      rate = real'(aw_window) / real'(window_end - window_start);
      $display("write bursts: %0.3f AW handshakes per cycle", rate);
      if (rate < 0.99) fail("AW handshakes below one per cycle with single-transfer writes");
    end
    $display("cycles %0d, bursts %0d, errors %0d", cycle, burst_count, errors);
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL");
    $finish;
  end

endmodule
