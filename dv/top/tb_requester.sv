module tb_requester
  import slc_pkg::*;
  import tb_pkg::*;
  import tb_model_pkg::*;
#(
  parameter int PORT = 0
) (
  input  logic        clk,
  input  logic        rst_n,
  output logic        awvalid,
  input  logic        awready,
  output logic [5:0]  awid,
  output logic [39:0] awaddr,
  output logic [7:0]  awlen,
  output logic [2:0]  awsize,
  output logic [1:0]  awburst,
  output logic        awlock,
  output logic [5:0]  awuser,
  output logic        wvalid,
  input  logic        wready,
  output bus_t        wdata,
  output strb_t       wstrb,
  output logic        wlast,
  output lanes_t      wuser,
  input  logic        bvalid,
  output logic        bready,
  input  logic [5:0]  bid,
  input  logic [1:0]  bresp,
  output logic        arvalid,
  input  logic        arready,
  output logic [5:0]  arid,
  output logic [39:0] araddr,
  output logic [7:0]  arlen,
  output logic [2:0]  arsize,
  output logic [1:0]  arburst,
  output logic        arlock,
  output logic [5:0]  aruser,
  input  logic        rvalid,
  output logic        rready,
  input  logic [5:0]  rid,
  input  bus_t        rdata,
  input  logic [1:0]  rresp,
  input  logic        rlast,
  input  lanes_t      ruser
);

  class txn_fifo;
    axi_txn q[$];
  endclass

  axi_txn ar_current;
  axi_txn aw_current;
  axi_txn w_queue[$];
  int w_beat;
  txn_fifo reads_out[64];
  txn_fifo writes_out[64];
  int r_beat[64];
  int r_hold;
  int b_hold;
  int w_hold;

  function automatic void make_fifos();
    for (int id = 0; id < 64; id++) begin
      reads_out[id] = new;
      writes_out[id] = new;
    end
  endfunction

  function automatic void abort_all();
    for (int id = 0; id < 64; id++) begin
      foreach (reads_out[id].q[i]) txn_done(reads_out[id].q[i], 1);
      foreach (writes_out[id].q[i]) txn_done(writes_out[id].q[i], 1);
      reads_out[id].q.delete();
      writes_out[id].q.delete();
      r_beat[id] = 0;
    end
    foreach (w_queue[i]) txn_done(w_queue[i], 1);
    if (ar_current != null) txn_done(ar_current, 1);
    while (ar_queue[PORT].size() > 0) txn_done(ar_queue[PORT].pop_front(), 1);
    while (aw_queue[PORT].size() > 0) txn_done(aw_queue[PORT].pop_front(), 1);
    w_queue.delete();
    ar_current = null;
    aw_current = null;
    w_beat = 0;
  endfunction

  function automatic void check_accept(string channel);
    if (!init_complete())
      tb_error($sformatf("port %0d accepted %s before initialization finished", PORT, channel));
  endfunction

  // READ DATA CHECK
  function automatic void check_r(axi_txn t, int beat, bus_t data, int resp, lanes_t poison,
                                  bit last);
    logic [39:0] addr;
    int lo;
    int hi;
    la_t line;
    line_op op;
    int expected;
    bit touched_poison;
    bit other_poison;
    int first_byte;
    beat_span(t, beat, addr, lo, hi);
    line = addr[39:6];
    first_byte = int'((addr & ~40'(BUS_BYTES - 1)) % 64) + lo;
    op = null;
    if (t.burst == 0) op = t.ops[beat];
    else foreach (t.ops[i]) if (t.ops[i].line == line && t.ops[i].need[first_byte]) op = t.ops[i];
    if (last != (beat == t.len))
      tb_error($sformatf(
               "port %0d id %0d RLAST %0d on beat %0d of %0d", PORT, t.id, last, beat, t.beats()));
    if (op == null) return;
    if (!op.committed) begin
      tb_error(
        $sformatf(
        "port %0d id %0d read data for line %09h before its line op committed", PORT, t.id, line));
      return;
    end
    touched_poison = 0;
    other_poison = 0;
    // Words of the same 32 B internal beat outside the transfer may also turn the
    // response into SLVERR, so they are tolerated but not required.
    for (int word = 0; word < 8; word++) begin
      bit touched;
      int first;
      first = word * 8 - int'((addr & ~40'(BUS_BYTES - 1)) % 64);
      touched = (first + 7 >= lo) && (first <= hi) && first >= 0 && first < BUS_BYTES;
      if (op.snap.poison[word]) begin
        if (touched) touched_poison = 1;
        else if (word / 4 == int'(addr % 64) / 32) other_poison = 1;
      end
    end
    if (op.mshr != null && op.mshr.err != 0) begin
      if (resp != op.mshr.err)
        tb_error($sformatf(
                 "port %0d id %0d line %09h RRESP %0d, the failed fill gives %0d",
                 PORT,
                 t.id,
                 line,
                 resp,
                 op.mshr.err
                 ));
      return;
    end
    if (op.snap.undef || !t.check_data) return;
    expected = touched_poison ? 2 : (op.excl ? 1 : 0);
    if (resp != expected && !(other_poison && resp == 2)) begin
      tb_error($sformatf(
               "port %0d id %0d line %09h beat %0d RRESP %0d, expected %0d",
               PORT,
               t.id,
               line,
               beat,
               resp,
               expected
               ));
    end
    for (int lane = lo; lane <= hi; lane++) begin
      int offset;
      offset = int'((addr & ~40'(BUS_BYTES - 1)) % 64) + lane;
      if (op.snap.poison[offset/8]) begin
        if (!poison[lane/8])
          tb_error($sformatf(
                   "port %0d line %09h word %0d poisoned but RUSER lane %0d clear",
                   PORT,
                   line,
                   offset / 8,
                   lane / 8
                   ));
      end else if (data[8*lane+:8] !== op.snap.data[8*offset+:8]) begin
        tb_error($sformatf(
                 "port %0d id %0d line %09h byte %0d read %02h, latest committed write gives %02h",
                 PORT,
                 t.id,
                 line,
                 offset,
                 data[8*lane+:8],
                 op.snap.data[8*offset+:8]
                 ));
        return;
      end else if (poison[lane/8]) begin
        tb_error($sformatf(
                 "port %0d line %09h word %0d clean but RUSER lane %0d set",
                 PORT,
                 line,
                 offset / 8,
                 lane / 8
                 ));
        return;
      end
    end
  endfunction

  function automatic void check_b(axi_txn t, int resp);
    int expected;
    foreach (t.ops[i]) begin
      if (!t.ops[i].committed) begin
        tb_error($sformatf("port %0d id %0d B before line %09h committed", PORT, t.id, t.ops[i].line
                 ));
      end
    end
    expected = 0;
    if (t.excl && t.ops.size() == 1 && t.ops[0].excl_ok) expected = 1;
    if (resp != expected)
      tb_error(
        $sformatf(
        "port %0d id %0d addr %010h BRESP %0d, expected %0d", PORT, t.id, t.addr, resp, expected));
  endfunction

  // CHANNELS
  always @(posedge clk or negedge rst_n) begin
    if (reads_out[0] == null) make_fifos();
    if (!rst_n) begin
      awvalid <= 0;
      wvalid <= 0;
      arvalid <= 0;
      bready <= 0;
      rready <= 0;
      r_hold = 0;
      b_hold = 0;
      w_hold = 0;
      abort_all();
    end else begin
      // READ ADDRESS
      if (arvalid && arready) begin
        check_accept("AR");
        ar_current.t_addr = cycle;
        expect_ops(ar_current);
        reads_out[ar_current.id].q.push_back(ar_current);
        ar_current = null;
        arvalid <= 0;
      end
      if (ar_current == null && ar_queue[PORT].size() > 0 && !chance(req_valid_gap)) begin
        ar_current = ar_queue[PORT].pop_front();
        arvalid <= 1;
        arid <= 6'(ar_current.id);
        araddr <= ar_current.addr;
        arlen <= 8'(ar_current.len);
        arsize <= 3'(ar_current.size);
        arburst <= 2'(ar_current.burst);
        arlock <= ar_current.lock;
        aruser <= ar_current.user;
      end

      // WRITE ADDRESS
      if (awvalid && awready) begin
        check_accept("AW");
        aw_current.t_addr = cycle;
        expect_ops(aw_current);
        writes_out[aw_current.id].q.push_back(aw_current);
        aw_current = null;
        awvalid <= 0;
      end
      if (aw_current == null && aw_queue[PORT].size() > 0 && !chance(req_valid_gap)) begin
        aw_current = aw_queue[PORT].pop_front();
        w_queue.push_back(aw_current);
        awvalid <= 1;
        awid <= 6'(aw_current.id);
        awaddr <= aw_current.addr;
        awlen <= 8'(aw_current.len);
        awsize <= 3'(aw_current.size);
        awburst <= 2'(aw_current.burst);
        awlock <= aw_current.lock;
        awuser <= aw_current.user;
      end

      // WRITE DATA
      if (wvalid && wready) begin
        check_accept("W");
        w_beat++;
        if (w_beat == w_queue[0].beats()) begin
          void'(w_queue.pop_front());
          w_beat = 0;
        end
        wvalid <= 0;
      end
      if (w_queue.size() > 0 && !(wvalid && !wready) && !chance(
          req_valid_gap
        ) && !hold_run(
          w_hold, w_hold_pct, w_hold_max
        )) begin
        wvalid <= 1;
        wdata <= w_queue[0].wdata[w_beat];
        wstrb <= w_queue[0].wstrb[w_beat];
        wuser <= w_queue[0].wuser[w_beat];
        wlast <= (w_beat == w_queue[0].len);
      end

      // READ DATA
      if (rvalid && rready) begin
        if (reads_out[rid].q.size() == 0) begin
          tb_error($sformatf("port %0d R beat for id %0d with no read outstanding", PORT, rid));
        end else begin
          axi_txn t;
          t = reads_out[rid].q[0];
          if (t.t_first < 0) t.t_first = cycle;
          t.rdata.push_back(rdata);
          t.rresp.push_back(int'(rresp));
          t.ruser.push_back(ruser);
          check_r(t, r_beat[rid], rdata, int'(rresp), ruser, rlast);
          req_r_beats[PORT]++;
          r_beat[rid]++;
          last_progress = cycle;
          if (rlast || r_beat[rid] == t.beats()) begin
            txn_done(t, 0);
            r_beat[rid] = 0;
            void'(reads_out[rid].q.pop_front());
          end
        end
      end
      rready <= !(hold_run(r_hold, ready_hold_pct, ready_hold_max) || chance(req_ready_gap));

      // WRITE RESPONSE
      if (bvalid && bready) begin
        if (writes_out[bid].q.size() == 0) begin
          tb_error($sformatf("port %0d B for id %0d with no write outstanding", PORT, bid));
        end else begin
          axi_txn t;
          t = writes_out[bid].q.pop_front();
          t.bresp = int'(bresp);
          check_b(t, int'(bresp));
          txn_done(t, 0);
        end
      end
      bready <= !(hold_run(b_hold, ready_hold_pct, ready_hold_max) || chance(req_ready_gap));
    end
  end

endmodule
