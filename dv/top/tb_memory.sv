module tb_memory
  import slc_pkg::*;
  import tb_pkg::*;
  import tb_model_pkg::*;
#(
  parameter int MPORT = 0
) (
  input  logic        clk,
  input  logic        rst_n,
  input  logic        awvalid,
  output logic        awready,
  input  logic [7:0]  awid,
  input  logic [39:0] awaddr,
  input  logic [7:0]  awlen,
  input  logic [2:0]  awsize,
  input  logic [1:0]  awburst,
  input  logic        wvalid,
  output logic        wready,
  input  bus_t        wdata,
  input  strb_t       wstrb,
  input  logic        wlast,
  input  lanes_t      wuser,
  output logic        bvalid,
  input  logic        bready,
  output logic [7:0]  bid,
  output logic [1:0]  bresp,
  input  logic        arvalid,
  output logic        arready,
  input  logic [7:0]  arid,
  input  logic [39:0] araddr,
  input  logic [7:0]  arlen,
  input  logic [2:0]  arsize,
  input  logic [1:0]  arburst,
  output logic        rvalid,
  input  logic        rready,
  output logic [7:0]  rid,
  output bus_t        rdata,
  output logic [1:0]  rresp,
  output logic        rlast,
  output lanes_t      ruser
);

  class job;
    int id;
    la_t line;
    logic [39:0] addr;
    longint ready_cycle;
    int resp;
    int beat;
    mshr_rec mshr;
    wb_rec wb;
  endclass

  class job_fifo;
    job q[$];
  endclass

  job_fifo reads[256];
  job_fifo bresps[256];
  job aw_jobs[$];
  bus_t w_data[$];
  strb_t w_strb[$];
  lanes_t w_poison[$];
  job r_current;
  job b_current;

  function automatic void make_fifos();
    for (int id = 0; id < 256; id++) begin
      reads[id] = new;
      bresps[id] = new;
    end
  endfunction

  int used_ids[$];

  function automatic void note_id(int id);
    foreach (used_ids[i]) if (used_ids[i] == id) return;
    used_ids.push_back(id);
  endfunction

  function automatic longint latency();
    return longint'(urange(mem_lat_min, mem_lat_max));
  endfunction

  function automatic longint b_latency();
    if (mem_b_lat_min < 0) return latency();
    return longint'(urange(mem_b_lat_min, mem_b_lat_max));
  endfunction

  function automatic int pick_error(int pct, la_t line, bit write);
    if (write && forced_wr_err.exists(line)) begin
      int resp = forced_wr_err[line];
      forced_wr_err.delete(line);
      return resp;
    end
    if (!write && forced_rd_err.exists(line)) begin
      int resp = forced_rd_err[line];
      forced_rd_err.delete(line);
      return resp;
    end
    if (pct > 0 && chance(pct)) return chance(50) ? 2 : 3;
    return 0;
  endfunction

  // Heads of the per-ID queues that are due, youngest or random first when reordering
  function automatic job pick_ready(job_fifo fifos[256], bit hold);
    int ids[$];
    if (hold) return null;
    foreach (used_ids[i]) begin
      int id = used_ids[i];
      if (fifos[id].q.size() > 0 && fifos[id].q[0].ready_cycle <= cycle) ids.push_back(id);
    end
    if (ids.size() == 0) return null;
    if (mem_newest_first) begin
      int best = ids[0];
      foreach (ids[i])
      if (fifos[ids[i]].q[0].ready_cycle > fifos[best].q[0].ready_cycle) best = ids[i];
      return fifos[best].q.pop_front();
    end
    if (!mem_reorder) begin
      int best = ids[0];
      foreach (ids[i])
      if (fifos[ids[i]].q[0].ready_cycle < fifos[best].q[0].ready_cycle) best = ids[i];
      return fifos[best].q.pop_front();
    end
    return fifos[ids[urange(0, ids.size()-1)]].q.pop_front();
  endfunction

  function automatic void check_line_rules(la_t line, bit write);
    if (mem_port_of(line) != MPORT)
      tb_error($sformatf("line %09h of slice %0d on memory port %0d", line, slice_of(line), MPORT));
    if (mem_wr_busy.exists(line) && mem_wr_busy[line] > 0) begin
      tb_error(
        $sformatf(
        "memory %s of line %09h while a write to it is outstanding", write ? "write" : "read", line
        ));
    end
    if (write && mem_rd_busy.exists(line) && mem_rd_busy[line] > 0) begin
      tb_error($sformatf("memory write of line %09h while a read of it is outstanding", line));
    end
  endfunction

  function automatic void accept_read();
    job j = new;
    la_t line;
    line = araddr[39:6];
    j.id = int'(arid);
    j.line = line;
    j.addr = araddr;
    j.ready_cycle = cycle + latency();
    j.beat = 0;
    if (arburst != 2'd2 || int'(arsize) != BUS_SIZE || int'(arlen) != MEM_BEATS - 1 || araddr % BUS_BYTES != 0) begin
      tb_error($sformatf(
               "memory read burst %0d size %0d len %0d addr %010h is not one wrapped line",
               arburst,
               arsize,
               arlen,
               araddr
               ));
    end
    check_line_rules(line, 0);
    mem_rd_busy[line] = (mem_rd_busy.exists(line) ? mem_rd_busy[line] : 0) + 1;
    mem_jobs++;
    mem_reads++;
    mem_line_reads[line] = mem_reads_of(line) + 1;
    mem_rd_inflight[MPORT]++;
    if (mem_rd_inflight[MPORT] > mem_rd_inflight_max) mem_rd_inflight_max = mem_rd_inflight[MPORT];
    begin
      int total;
      total = 0;
      for (int m = 0; m < NMEM; m++) total += mem_rd_inflight[m];
      if (total > mem_rd_inflight_total_max) mem_rd_inflight_total_max = total;
    end
    if (!mshr_open.exists(line) || mshr_open[line].fetched) begin
      tb_error($sformatf("memory read of line %09h without an open fetch in the model", line));
    end else begin
      j.mshr = mshr_open[line];
      j.mshr.fetched = 1;
    end
    j.resp = pick_error(mem_rd_err_pct, line, 0);
    note_id(j.id);
    reads[j.id].q.push_back(j);
  endfunction

  function automatic void finish_write(job j);
    line_val_t value;
    line_val_t stored;
    logic [511:0] data;
    logic [63:0] strb;
    logic [7:0] poison;
    data = '0;
    strb = '0;
    poison = '0;
    for (int beat = 0; beat < MEM_BEATS; beat++) begin
      bus_t beat_data = w_data.pop_front();
      strb_t beat_strb = w_strb.pop_front();
      lanes_t beat_poison = w_poison.pop_front();
      data[beat * DATA_W +: DATA_W] = beat_data;
      strb[beat * BUS_BYTES +: BUS_BYTES] = beat_strb;
      for (int lane = 0; lane < LANES; lane++) begin
        if (beat_poison[lane] && beat_strb[8*lane+:8] != 0) poison[beat*LANES+lane] = 1;
      end
    end
    if (j.wb != null) begin
      wb_rec w = j.wb;
      if (strb != w.strb)
        tb_error($sformatf(
                 "write-back of line %09h strobes %016h, expected %016h", j.line, strb, w.strb));
      if (!w.value.undef) begin
        for (int b = 0; b < 64; b++) begin
          if (w.strb[b] && !w.value.poison[b/8] && data[8*b+:8] !== w.value.data[8*b+:8]) begin
            tb_error($sformatf(
                     "write-back of line %09h byte %0d is %02h, expected %02h",
                     j.line,
                     b,
                     data[8*b+:8],
                     w.value.data[8*b+:8]
                     ));
            break;
          end
        end
        for (int word = 0; word < 8; word++) begin
          if (w.strb[8*word+:8] != 0 && poison[word] != w.value.poison[word]) begin
            tb_error($sformatf(
                     "write-back of line %09h word %0d poison %0d, expected %0d",
                     j.line,
                     word,
                     poison[word],
                     w.value.poison[word]
                     ));
          end
        end
      end
    end
    j.resp = pick_error(mem_wr_err_pct, j.line, 1);
    if (j.resp == 0) begin
      stored = merge_bytes(mem_get(j.line), data, strb, poison);
      mem_store[j.line] = stored;
    end
    j.ready_cycle = cycle + b_latency();
    note_id(j.id);
    bresps[j.id].q.push_back(j);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (reads[0] == null) make_fifos();
    if (!rst_n) begin
      awready <= 0;
      wready <= 0;
      arready <= 0;
      rvalid <= 0;
      bvalid <= 0;
      for (int id = 0; id < 256; id++) begin
        foreach (reads[id].q[i]) mem_rd_busy[reads[id].q[i].line]--;
        foreach (bresps[id].q[i]) mem_wr_busy[bresps[id].q[i].line]--;
        reads[id].q.delete();
        bresps[id].q.delete();
      end
      foreach (aw_jobs[i]) mem_wr_busy[aw_jobs[i].line]--;
      if (r_current != null) mem_rd_busy[r_current.line]--;
      if (b_current != null) mem_wr_busy[b_current.line]--;
      aw_jobs.delete();
      w_data.delete();
      w_strb.delete();
      w_poison.delete();
      r_current = null;
      b_current = null;
      mem_rd_inflight[MPORT] = 0;
      mem_jobs = 0;
    end else begin
      // READ ADDRESS
      if (arvalid && arready) accept_read();
      arready <= !chance(mem_ready_gap);

      // READ DATA
      if (rvalid && rready) begin
        mem_r_beats[MPORT]++;
        r_current.beat++;
        rvalid <= 0;
        if (r_current.beat == MEM_BEATS) begin
          if (r_current.mshr != null) begin
            r_current.mshr.fill_cycle = cycle;
            r_current.mshr.err = r_current.resp;
          end
          mem_rd_busy[r_current.line]--;
          mem_rd_inflight[MPORT]--;
          mem_jobs--;
          last_progress = cycle;
          r_current = null;
        end
      end
      if (r_current == null) begin
        r_current = pick_ready(reads, mem_hold_r);
        if (r_current != null) mem_fills_started++;
      end
      if (r_current != null && !(rvalid && !rready) && !chance(mem_valid_gap)) begin
        line_val_t value;
        int offset;
        value = mem_get(r_current.line);
        offset = int'((r_current.addr % 64 + 40'(r_current.beat * BUS_BYTES)) % 64);
        rvalid <= 1;
        rid <= 8'(r_current.id);
        rdata <= value.data[8*offset +: DATA_W];
        for (int lane = 0; lane < LANES; lane++) ruser[lane] <= value.poison[offset/8+lane];
        rresp <= 2'(r_current.resp);
        rlast <= (r_current.beat == MEM_BEATS - 1);
      end

      // WRITE ADDRESS AND DATA
      if (awvalid && awready) begin
        job j;
        j = new;
        j.id = int'(awid);
        j.line = awaddr[39:6];
        j.addr = awaddr;
        if (awburst != 2'd1 || int'(awsize) != BUS_SIZE || int'(awlen) != MEM_BEATS - 1 || awaddr % 64 != 0) begin
          tb_error($sformatf(
                   "memory write burst %0d size %0d len %0d addr %010h is not one whole line",
                   awburst,
                   awsize,
                   awlen,
                   awaddr
                   ));
        end
        check_line_rules(j.line, 1);
        mem_wr_busy[j.line] = (mem_wr_busy.exists(j.line) ? mem_wr_busy[j.line] : 0) + 1;
        mem_jobs++;
        if (!wb_open.exists(j.line) || wb_open[j.line].sent) begin
          tb_error($sformatf(
                   "memory write of line %09h that the model has no write-back for", j.line));
        end else begin
          j.wb = wb_open[j.line];
          j.wb.sent = 1;
        end
        aw_jobs.push_back(j);
      end
      if (wvalid && wready) begin
        w_data.push_back(wdata);
        w_strb.push_back(wstrb);
        w_poison.push_back(wuser);
        mem_w_beats[MPORT]++;
        if (wlast != (w_data.size() % MEM_BEATS == 0))
          tb_error($sformatf("memory port %0d WLAST misplaced", MPORT));
      end
      while (aw_jobs.size() > 0 && w_data.size() >= MEM_BEATS) finish_write(aw_jobs.pop_front());
      awready <= !chance(mem_ready_gap);
      wready <= !chance(mem_ready_gap);

      // WRITE RESPONSE
      if (bvalid && bready) begin
        if (b_current.wb != null) begin
          b_current.wb.b_cycle = cycle;
          b_current.wb.resp = b_current.resp;
        end
        if (b_current.resp != 0) begin
          line_val_t value;
          value = image_get(b_current.line);
          value.undef = 1;
          image[b_current.line] = value;
          undefined_seen = 1;
        end
        mem_wr_busy[b_current.line]--;
        mem_jobs--;
        last_progress = cycle;
        b_current = null;
        bvalid <= 0;
      end
      if (b_current == null) b_current = pick_ready(bresps, mem_hold_b);
      if (b_current != null && !(bvalid && !bready) && !chance(mem_valid_gap)) begin
        bvalid <= 1;
        bid <= 8'(b_current.id);
        bresp <= 2'(b_current.resp);
      end
    end
  end

endmodule
