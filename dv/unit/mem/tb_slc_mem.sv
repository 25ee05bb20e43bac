// Random fill and write-back testbench for one memory port against an AXI4 memory model.
module tb_slc_mem;
  import slc_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam variant_e Variant = VARIANT_SLC2;
`else
  localparam variant_e Variant = VARIANT_SLC8;
`endif
  localparam int DataW = port_data_width(Variant);
  localparam int N = num_slices(Variant) / num_mem_ports(Variant);
  localparam int Lanes = DataW / 64;
  localparam int MemBeats = 512 / DataW;
  localparam int BeatBytes = DataW / 8;
  localparam int PoolLines = 48;
  localparam int TrafficCycles = 20000;
  localparam int ResetCycle = 8000;
  localparam int Watchdog = 80000;

  typedef logic [511:0] line_data_t;
  typedef logic [7:0] line_poison_t;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic       [N-1:0]        fill_req_valid;
  logic       [N-1:0]        fill_req_ready;
  fill_req_t  [N-1:0]        fill_req;
  logic       [N-1:0]        fill_valid;
  fill_beat_t [N-1:0]        fill;
  logic       [N-1:0]        wb_valid;
  logic       [N-1:0]        wb_ready;
  wb_beat_t   [N-1:0]        wb;
  logic       [N-1:0]        wb_ack_valid;
  wb_ack_t    [N-1:0]        wb_ack;
  logic                      awvalid;
  logic                      awready;
  logic       [M_ID_W-1:0]   awid;
  logic       [PA_W-1:0]     awaddr;
  logic       [AXLEN_W-1:0]  awlen;
  logic       [AXSIZE_W-1:0] awsize;
  logic       [1:0]          awburst;
  logic                      wvalid;
  logic                      wready;
  logic       [DataW-1:0]    wdata;
  logic       [DataW/8-1:0]  wstrb;
  logic                      wlast;
  logic       [Lanes-1:0]    wuser;
  logic                      bvalid;
  logic                      bready;
  logic       [M_ID_W-1:0]   bid;
  logic       [1:0]          bresp;
  logic                      arvalid;
  logic                      arready;
  logic       [M_ID_W-1:0]   arid;
  logic       [PA_W-1:0]     araddr;
  logic       [AXLEN_W-1:0]  arlen;
  logic       [AXSIZE_W-1:0] arsize;
  logic       [1:0]          arburst;
  logic                      rvalid;
  logic                      rready;
  logic       [M_ID_W-1:0]   rid;
  logic       [DataW-1:0]    rdata;
  logic       [1:0]          rresp;
  logic                      rlast;
  logic       [Lanes-1:0]    ruser;

  slc_mem #(
    .DATA_W     (DataW),
    .NUM_SLICES (N)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .fill_req_valid_i (fill_req_valid),
    .fill_req_ready_o (fill_req_ready),
    .fill_req_i       (fill_req),
    .fill_valid_o     (fill_valid),
    .fill_o           (fill),
    .wb_valid_i       (wb_valid),
    .wb_ready_o       (wb_ready),
    .wb_i             (wb),
    .wb_ack_valid_o   (wb_ack_valid),
    .wb_ack_o         (wb_ack),
    .awvalid_o        (awvalid),
    .awready_i        (awready),
    .awid_o           (awid),
    .awaddr_o         (awaddr),
    .awlen_o          (awlen),
    .awsize_o         (awsize),
    .awburst_o        (awburst),
    .wvalid_o         (wvalid),
    .wready_i         (wready),
    .wdata_o          (wdata),
    .wstrb_o          (wstrb),
    .wlast_o          (wlast),
    .wuser_o          (wuser),
    .bvalid_i         (bvalid),
    .bready_o         (bready),
    .bid_i            (bid),
    .bresp_i          (bresp),
    .arvalid_o        (arvalid),
    .arready_i        (arready),
    .arid_o           (arid),
    .araddr_o         (araddr),
    .arlen_o          (arlen),
    .arsize_o         (arsize),
    .arburst_o        (arburst),
    .rvalid_i         (rvalid),
    .rready_o         (rready),
    .rid_i            (rid),
    .rdata_i          (rdata),
    .rresp_i          (rresp),
    .rlast_i          (rlast),
    .ruser_i          (ruser)
  );

  // SHARED STATE
  int          cycle;
  int          errors;
  bit          traffic;
  int unsigned fill_rate, wb_rate, ready_rate, valid_rate, error_rate;

  line_data_t   mem_data   [line_addr_t];   // memory model contents
  line_poison_t mem_poison [line_addr_t];
  line_data_t   ref_data   [line_addr_t];   // what the slices wrote, in issue order
  line_poison_t ref_poison [line_addr_t];
  bit           rd_out [line_addr_t];       // lines with a fill outstanding on this port
  bit           wr_out [line_addr_t];       // lines with a write-back outstanding
  logic [3:0][1:0] rd_err [line_addr_t];    // per 32 B beat, worst memory response
  axi_resp_e    wr_err [line_addr_t];
  line_addr_t   pool [N][PoolLines];
  longint fills_done, wbs_done, fill_errors, wb_errors;

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic fail(string text);
    errors++;
    $display("%%Error: cycle %0d: %s", cycle, text);
  endtask

  function automatic line_data_t initial_data(line_addr_t line);
    line_data_t data;
    for (int word = 0; word < 16; word++) data[word*32+:32] = 32'(line * 16 + word) ^ 32'h5a5a_0000;
    return data;
  endfunction

  function automatic line_data_t ref_line(line_addr_t line);
    return ref_data.exists(line) ? ref_data[line] : initial_data(line);
  endfunction

  function automatic line_poison_t ref_line_poison(line_addr_t line);
    return ref_poison.exists(line) ? ref_poison[line] : '0;
  endfunction

  function automatic line_data_t mem_line(line_addr_t line);
    return mem_data.exists(line) ? mem_data[line] : initial_data(line);
  endfunction

  function automatic line_poison_t mem_line_poison(line_addr_t line);
    return mem_poison.exists(line) ? mem_poison[line] : '0;
  endfunction

  function automatic logic [1:0] worse(logic [1:0] a, logic [1:0] b);
    if (a == RESP_DECERR || b == RESP_DECERR) return RESP_DECERR;
    if (a == RESP_SLVERR || b == RESP_SLVERR) return RESP_SLVERR;
    return RESP_OKAY;
  endfunction

  // SLICE MODELS
  bit         mshr_busy [N][MSHRS];
  line_addr_t mshr_line [N][MSHRS];
  bit         mshr_crit [N][MSHRS];
  int         mshr_beats [N][MSHRS];
  bit         wbe_busy [N][WBS];
  line_addr_t wbe_line [N][WBS];
  int         wb_beat_next [N];        // -1 idle, else next beat to present
  wb_beat_t   wb_pending [N];          // second beat of the line being sent

  function automatic int pick_line(int s, output line_addr_t line);
    for (int attempt = 0; attempt < 4; attempt++) begin
      line = pool[s][$urandom_range(PoolLines-1)];
      if (!rd_out.exists(line) && !wr_out.exists(line)) return 1;
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < N; s++) begin
      // fill requests
      if (rst_n && fill_req_valid[s] && fill_req_ready[s]) begin
        fill_req_valid[s] <= 1'b0;
      end else if (!fill_req_valid[s] && traffic && chance(fill_rate)) begin
        int         free;
        line_addr_t line;
        free = -1;
        for (int m = 0; m < MSHRS; m++) if (!mshr_busy[s][m] && free < 0 && chance(50)) free = m;
        if (free >= 0 && pick_line(s, line)) begin
          mshr_busy[s][free]  = 1'b1;
          mshr_line[s][free]  = line;
          mshr_crit[s][free]  = 1'($urandom);
          mshr_beats[s][free] = 0;
          rd_out[line] = 1'b1;
          fill_req[s] <= '{line: line, crit_beat: mshr_crit[s][free], mshr: MSHR_W'(free)};
          fill_req_valid[s] <= 1'b1;
        end
      end

      // fill beats
      if (rst_n && fill_valid[s]) begin
        fill_beat_t beat;
        int         m;
        line_addr_t line;
        int         index;
        beat = fill[s];
        m    = int'(beat.mshr);
        if (m >= MSHRS || !mshr_busy[s][m]) begin
          fail($sformatf("slice %0d fill beat for idle MSHR %0d", s, m));
        end else begin
          line  = mshr_line[s][m];
          index = (mshr_beats[s][m] == 0) ? int'(mshr_crit[s][m]) : int'(!mshr_crit[s][m]);
          if (int'(beat.beat) != index)
            fail($sformatf("slice %0d MSHR %0d beat %0d arrived as beat %0d", s, m, index, beat.beat
                 ));
          if (beat.data != ref_line(line) [index*256+:256])
            fail($sformatf("slice %0d MSHR %0d line %0h beat %0d data mismatch", s, m, line, index
                 ));
          if (beat.poison != ref_line_poison(line) [index*4+:4])
            fail($sformatf("slice %0d MSHR %0d poison mismatch", s, m));
          if (beat.resp != axi_resp_e'(rd_err[line][index]))
            fail($sformatf(
                 "slice %0d MSHR %0d beat %0d resp %0d, expected %0d",
                 s,
                 m,
                 index,
                 beat.resp,
                 rd_err[line][index]
                 ));
          if (beat.last != (mshr_beats[s][m] == 1))
            fail($sformatf("slice %0d MSHR %0d last flag wrong", s, m));
          if (beat.resp != RESP_OKAY) fill_errors++;
          mshr_beats[s][m]++;
          if (mshr_beats[s][m] == 2) begin
            mshr_busy[s][m] = 1'b0;
            rd_out.delete(line);
            rd_err.delete(line);
            fills_done++;
          end
        end
      end

      // write-back beats, beat 0 then beat 1
      if (rst_n && wb_valid[s] && wb_ready[s]) begin
        wb_valid[s] <= 1'b0;
        if (wb_beat_next[s] == 0) begin
          wb_beat_next[s] = 1;
          if (chance(70)) begin
            wb[s]       <= wb_pending[s];
            wb_valid[s] <= 1'b1;
          end
        end else begin
          wb_beat_next[s] = -1;
        end
      end else if (!wb_valid[s] && wb_beat_next[s] == 1) begin
        wb[s]       <= wb_pending[s];
        wb_valid[s] <= 1'b1;
      end else if (!wb_valid[s] && wb_beat_next[s] < 0 && traffic && chance(wb_rate)) begin
        int           free;
        line_addr_t   line;
        line_data_t   data;
        logic [63:0]  strb;
        line_poison_t poison;
        line_data_t   old;
        line_poison_t old_poison;
        free = -1;
        for (int e = 0; e < WBS; e++) if (!wbe_busy[s][e] && free < 0 && chance(50)) free = e;
        if (free >= 0 && pick_line(s, line)) begin
          for (int word = 0; word < 16; word++) data[word*32+:32] = $urandom;
          strb   = chance(60) ? '1 : {$urandom, $urandom};
          poison = chance(20) ? 8'($urandom) : '0;
          old        = ref_line(line);
          old_poison = ref_line_poison(line);
          for (int byte_index = 0; byte_index < 64; byte_index++) begin
            if (strb[byte_index]) old[byte_index*8+:8] = data[byte_index*8+:8];
          end
          for (int lane = 0; lane < 8; lane++) begin
            if (strb[lane*8+:8] != '0) old_poison[lane] = poison[lane];
          end
          ref_data[line]   = old;
          ref_poison[line] = old_poison;
          wr_out[line]     = 1'b1;
          wbe_busy[s][free] = 1'b1;
          wbe_line[s][free] = line;
          wb[s] <= '{
            line: line,
            wb: WB_W'(free),
            beat: 1'b0,
            last: 1'b0,
            data: data[255:0],
            strb: strb[31:0],
            poison: poison[3:0]
          };
          wb_pending[s] = '{
            line: line,
            wb: WB_W'(free),
            beat: 1'b1,
            last: 1'b1,
            data: data[511:256],
            strb: strb[63:32],
            poison: poison[7:4]
          };
          wb_valid[s] <= 1'b1;
          wb_beat_next[s] = 0;
        end
      end

      // write-back acks
      if (rst_n && wb_ack_valid[s]) begin
        int e;
        e = int'(wb_ack[s].wb);
        if (!wbe_busy[s][e]) begin
          fail($sformatf("slice %0d ack for idle write-back entry %0d", s, e));
        end else begin
          if (wb_ack[s].resp != wr_err[wbe_line[s][e]])
            fail($sformatf(
                 "slice %0d write-back %0d resp %0d, expected %0d",
                 s,
                 e,
                 wb_ack[s].resp,
                 wr_err[wbe_line[s][e]]
                 ));
          if (wb_ack[s].resp != RESP_OKAY) wb_errors++;
          wbe_busy[s][e] = 1'b0;
          wr_out.delete(wbe_line[s][e]);
          wr_err.delete(wbe_line[s][e]);
          wbs_done++;
        end
      end
    end
  end

  // MEMORY MODEL
  typedef struct packed {
    logic [M_ID_W-1:0] id;
    line_addr_t        line;
    logic [1:0]        start;     // first memory beat within the line
    logic [2:0]        sent;
    logic [3:0][1:0]   resp;      // per memory beat
    int                ready_at;
  } mem_read_t;

  typedef struct packed {
    logic [M_ID_W-1:0] id;
    line_addr_t        line;
    int                ready_at;
  } mem_write_t;

  mem_read_t reads[$];
  typedef struct packed {
    line_data_t   data;
    logic [63:0]  strb;
    line_poison_t poison;
  } w_burst_t;

  mem_write_t aws [$];           // AW taken, W not complete
  w_burst_t   w_bursts [$];      // W complete, AW not yet taken
  mem_write_t bqueue [$];        // waiting for B
  int         current_read;      // index of the read on R, -1 when none
  int         aw_taken;          // AW handshakes so far
  int         w_lines;           // writes whose W beats all arrived
  int         w_beat;
  line_data_t w_data;
  logic [63:0] w_strb;
  line_poison_t w_poison;
  int         aw_seen_at [$];    // cycle each AW was first presented

  function automatic bit id_first(int index);
    for (int other = 0; other < index; other++) if (reads[other].id == reads[index].id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit wid_first(int index);
    for (int other = 0; other < index; other++)
    if (bqueue[other].id == bqueue[index].id) return 1'b0;
    return 1'b1;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      // AR
      if (arvalid && arready) begin
        mem_read_t  read;
        line_addr_t line;
        logic [1:0] error;
        line = araddr[PA_W-1:6];
        if (arlen != AXLEN_W'(MemBeats - 1) || arsize != AXSIZE_W'($clog2(
            BeatBytes
          )) || arburst != BURST_WRAP)
          fail($sformatf("AR burst len %0d size %0d type %0d", arlen, arsize, arburst));
        if (araddr[4:0] != '0) fail($sformatf("AR address %0h not on a 32 B beat", araddr));
        read.id       = arid;
        read.line     = line;
        read.start    = 2'(araddr[5:0] / BeatBytes);
        read.sent     = '0;
        read.ready_at = cycle + $urandom_range(4, 80);
        error = chance(50) ? RESP_SLVERR : RESP_DECERR;
        for (int beat = 0; beat < 4; beat++)
        read.resp[beat] = (chance(error_rate) && beat < MemBeats) ? error : RESP_OKAY;
        if (chance(error_rate)) for (int beat = 0; beat < MemBeats; beat++) read.resp[beat] = error;
        rd_err[line] = '0;
        for (int beat = 0; beat < MemBeats; beat++) begin
          int slice_beat;
          slice_beat = ((int'(read.start) + beat) % MemBeats) * DataW / 256;
          rd_err[line][slice_beat] = worse(rd_err[line][slice_beat], read.resp[beat]);
        end
        reads.push_back(read);
      end
      arready <= chance(ready_rate);

      // R, with beats of different IDs interleaved
      if (rvalid) begin
        if (!rready) fail("R beat not taken");
      end
      rvalid <= 1'b0;
      if (chance(valid_rate)) begin
        int pick;
        int candidates [$];
        candidates.delete();
        for (int index = 0; index < reads.size(); index++) begin
          if (reads[index].ready_at <= cycle && id_first(index)) candidates.push_back(index);
        end
        if (candidates.size() > 0) begin
          int         beat;
          int         offset;
          line_data_t data;
          pick   = candidates[$urandom_range(candidates.size() - 1)];
          beat   = int'(reads[pick].sent);
          offset = ((int'(reads[pick].start) + beat) % MemBeats) * DataW;
          data   = mem_line(reads[pick].line);
          rvalid <= 1'b1;
          rid    <= reads[pick].id;
          rdata  <= data[offset+:DataW];
          ruser  <= mem_line_poison(reads[pick].line)[offset/64+:Lanes];
          rresp  <= reads[pick].resp[beat];
          rlast  <= (beat == MemBeats - 1);
          if (beat == MemBeats - 1) reads.delete(pick);
          else reads[pick].sent = 3'(beat + 1);
        end
      end

      // AW
      if (awvalid && aw_seen_at.size() == aw_taken) aw_seen_at.push_back(cycle);
      if (awvalid && awready) begin
        mem_write_t write;
        if (awlen != AXLEN_W'(MemBeats - 1) || awsize != AXSIZE_W'($clog2(
            BeatBytes
          )) || awburst != BURST_INCR)
          fail($sformatf("AW burst len %0d size %0d type %0d", awlen, awsize, awburst));
        if (awaddr[5:0] != '0) fail($sformatf("AW address %0h not line aligned", awaddr));
        write.id       = awid;
        write.line     = awaddr[PA_W-1:6];
        write.ready_at = 0;
        aws.push_back(write);
        aw_taken++;
      end
      awready <= chance(ready_rate);

      // W, in AW order and never ahead of its AW
      if (wvalid && wready) begin
        if (w_lines >= aw_seen_at.size()) fail("W beat before its AW was presented");
        w_data[w_beat*DataW+:DataW]        = wdata;
        w_strb[w_beat*(DataW/8)+:DataW/8]  = wstrb;
        w_poison[w_beat*Lanes+:Lanes]      = wuser;
        if (wlast != (w_beat == MemBeats - 1)) fail("WLAST on the wrong beat");
        w_beat++;
        if (w_beat == MemBeats) begin
          w_beat = 0;
          w_bursts.push_back('{data: w_data, strb: w_strb, poison: w_poison});
          w_lines++;
        end
      end

      // a W burst may complete before the slave takes its AW
      while (aws.size() > 0 && w_bursts.size() > 0) begin
        mem_write_t   write;
        w_burst_t     burst;
        line_data_t   data;
        line_poison_t poison;
        write  = aws.pop_front();
        burst  = w_bursts.pop_front();
        data   = mem_line(write.line);
        poison = mem_line_poison(write.line);
        for (int byte_index = 0; byte_index < 64; byte_index++) begin
          if (burst.strb[byte_index]) data[byte_index*8+:8] = burst.data[byte_index*8+:8];
        end
        for (int lane = 0; lane < 8; lane++) begin
          if (burst.strb[lane*8+:8] != '0) poison[lane] = burst.poison[lane];
        end
        mem_data[write.line]   = data;
        mem_poison[write.line] = poison;
        write.ready_at = cycle + $urandom_range(2, 60);
        wr_err[write.line] = chance(error_rate) ? (chance(50) ? RESP_SLVERR : RESP_DECERR) : RESP_OKAY;
        bqueue.push_back(write);
      end
      wready <= chance(ready_rate);

      // B, reordered across IDs
      if (bvalid && !bready) fail("B not taken");
      bvalid <= 1'b0;
      if (chance(valid_rate)) begin
        int candidates[$];
        candidates.delete();
        for (int index = 0; index < bqueue.size(); index++) begin
          if (bqueue[index].ready_at <= cycle && wid_first(index)) candidates.push_back(index);
        end
        if (candidates.size() > 0) begin
          int pick;
          pick = candidates[$urandom_range(candidates.size()-1)];
          bvalid <= 1'b1;
          bid    <= bqueue[pick].id;
          bresp  <= wr_err[bqueue[pick].line];
          bqueue.delete(pick);
        end
      end
    end
  end

  // RESET CHECK
  // The check starts at the second clock edge, because until the first one the flops may
  // still hold their power-up values.
  always @(posedge clk) begin
    if (cycle > 0 && (!rst_n || !dut.active_q)) begin
      if (fill_req_ready != '0 || wb_ready != '0 || rready || bready)
        fail("a transfer was taken during or right after reset");
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic model_reset();
    reads.delete();
    aws.delete();
    w_bursts.delete();
    bqueue.delete();
    aw_seen_at.delete();
    aw_taken = 0;
    w_lines  = 0;
    w_beat   = 0;
    rd_out.delete();
    wr_out.delete();
    rd_err.delete();
    wr_err.delete();
    // writes cut short by the reset leave memory as the model holds it
    ref_data   = mem_data;
    ref_poison = mem_poison;
    for (int s = 0; s < N; s++) begin
      for (int m = 0; m < MSHRS; m++) mshr_busy[s][m] = 1'b0;
      for (int e = 0; e < WBS; e++) wbe_busy[s][e] = 1'b0;
      wb_beat_next[s] = -1;
    end
    fill_req_valid = '0;
    wb_valid       = '0;
    rvalid         = 1'b0;
    bvalid         = 1'b0;
  endtask

  function automatic int outstanding();
    int count;
    count = reads.size() + aws.size() + w_bursts.size() + bqueue.size() + int'(rvalid) + int'(bvalid);
    for (int s = 0; s < N; s++) begin
      for (int m = 0; m < MSHRS; m++) count += int'(mshr_busy[s][m]);
      for (int e = 0; e < WBS; e++) count += int'(wbe_busy[s][e]);
      count += int'(fill_req_valid[s]) + int'(wb_valid[s]);
    end
    return count;
  endfunction

  // SEQUENCE
  initial begin
    int seed;
    // a falling edge at time zero resets the flops before the first clock
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle  = 0;
    traffic = 1'b0;
    fill_rate  = 50;
    wb_rate    = 40;
    ready_rate = 70;
    valid_rate = 80;
    error_rate = 8;
    for (int s = 0; s < N; s++) begin
      for (int index = 0; index < PoolLines; index++) begin
        pool[s][index] = {$urandom, $urandom};
        pool[s][index][2:0] = 3'(s);
      end
      for (int index = 0; index < 2; index++) begin
        fill_req[s] = '0;
        wb[s]       = '0;
      end
    end
    arready = 1'b0;
    awready = 1'b0;
    wready  = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    ruser = '0;
    bid = '0;
    bresp = '0;
    model_reset();

    // requests presented during reset must wait for it to end
    traffic = 1'b1;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    repeat (ResetCycle) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    ready_rate = $urandom_range(30, 100);
    valid_rate = $urandom_range(30, 100);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (TrafficCycles - ResetCycle) @(posedge clk);

    // drain
    traffic = 1'b0;
    ready_rate = 80;
    while (outstanding() != 0 && cycle < Watchdog) @(posedge clk);
    repeat (10) @(posedge clk);
    if (outstanding() != 0)
      fail($sformatf("%0d fills or write-backs never completed", outstanding()));
    $display("fills %0d (%0d error beats), write-backs %0d (%0d errors)", fills_done, fill_errors,
             wbs_done, wb_errors);
    if (fills_done == 0 || wbs_done == 0 || fill_errors == 0 || wb_errors == 0)
      fail("a kind of traffic never ran");
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(4 * Watchdog);
    $display("%%Error: cycle watchdog");
    $display("RESULT: FAIL");
    $finish;
  end

endmodule
