// Random unit test of slc_wb: victims, write-arounds with strobes, forwarding and B errors.
module tb_wb;
  import slc_pkg::*;

  localparam int unsigned Lines = 24;
  localparam int unsigned Ops = 3000;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned LookupDelay = 4;  // T1 lookup to commit_i
  localparam int unsigned SliceBits = 3;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = !clk_i;

  // DUT
  line_addr_t      lookup_line;
  wb_cam_t         cam;
  logic            free_valid;
  logic [WB_W-1:0] free_index;
  commit_t         commit;
  logic [WBS-1:0]  freed;
  logic            wr_valid;
  logic            wr_ready;
  logic [WB_W-1:0] wr_wb;
  logic            wr_beat;
  beat_t           wr;
  logic            rsp_valid;
  logic            rsp_ready;
  rd_rsp_t         rsp;
  logic            wb_valid;
  logic            wb_ready;
  wb_beat_t        wb;
  logic            wb_ack_valid;
  wb_ack_t         wb_ack;
  err_evt_t        err_evt;

  logic [WBS-1:0] wb_busy;

  slc_wb #(
    .SLICE_BITS(SliceBits)
  ) u_dut (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_line_i (lookup_line),
    .cam_o         (cam),
    .free_valid_o  (free_valid),
    .free_index_o  (free_index),
    .commit_i      (commit),
    .freed_o       (freed),
    .wr_valid_i    (wr_valid),
    .wr_ready_o    (wr_ready),
    .wr_wb_i       (wr_wb),
    .wr_beat_i     (wr_beat),
    .wr_i          (wr),
    .rsp_valid_o   (rsp_valid),
    .rsp_ready_i   (rsp_ready),
    .rsp_o         (rsp),
    .wb_valid_o    (wb_valid),
    .wb_ready_i    (wb_ready),
    .wb_o          (wb),
    .wb_ack_valid_i(wb_ack_valid),
    .wb_ack_i      (wb_ack),
    .err_evt_o     (err_evt),
    .wb_busy_o     (wb_busy)
  );

  // MODEL
  class entry_m;
    int         index;
    line_addr_t line;
    bit         around;
    bit [1:0]   got;
    int         sent;
    bit         acked;
    int         ack_cycle;
    beat_t      beats [2];
  endclass

  typedef struct {
    int         index;
    bit         beat;
    beat_t      data;
  } wr_item_t;

  typedef struct {
    int         due;
    int         index;
    axi_resp_e  resp;
  } ack_item_t;

  typedef struct {
    int         due;
    line_addr_t line;
    int         index;
  } lookup_item_t;

  class forward_m;
    entry_m     entry;
    bit [1:0]   mask;
    bit         crit;
    bit         excl;
    int         sent;
  endclass

  entry_m       entries [WBS];
  forward_m     forwards [int];
  line_addr_t   pool [Lines];
  wr_item_t     wr_items [$];
  ack_item_t    acks [$];
  lookup_item_t lookups [$];
  line_addr_t   err_expect [$];

  int cycle;
  int errors;
  int seed;
  int rsp_pct;
  int forward_pct;
  int committed;
  int cov_victim, cov_around_single, cov_forward, cov_forward_after_ack, cov_b_error, cov_poison;
  int cov_send_drop, cov_forward_again;

  function automatic void fail(string msg);
    errors++;
    $display("%%Error: cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic entry_m entry_of(line_addr_t line);
    foreach (entries[i]) if (entries[i] != null && entries[i].line == line) return entries[i];
    return null;
  endfunction

  function automatic int lowest_free();
    foreach (entries[i]) if (entries[i] == null) return i;
    return -1;
  endfunction

  function automatic int busy_entries();
    int busy = 0;
    foreach (entries[i]) if (entries[i] != null) busy++;
    return busy;
  endfunction

  function automatic int free_key();
    int key;
    do key = $urandom_range(0, 255); while (forwards.exists(key));
    return key;
  endfunction

  function automatic bit [255:0] random_beat();
    return {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic void allocate(commit_t c);
    entry_m entry = new();
    entry.index  = c.wb;
    entry.around = c.outcome == OUT_WR_AROUND;
    entry.line   = entry.around ? c.line : c.victim_line;
    entries[c.wb] = entry;
    for (int beat = 0; beat < 2; beat++) begin
      wr_item_t item;
      item.index = c.wb;
      item.beat  = 1'(beat);
      item.data  = '0;
      if (!entry.around) begin
        item.data.data = random_beat();
        item.data.strb = '1;
        for (int w = 0; w < 4; w++) item.data.poison[w] = $urandom_range(0, 9) == 0;
      end else if (c.beat_mask[beat]) begin
        item.data.data = random_beat();
        item.data.strb = $urandom;
        if (item.data.strb == '0) item.data.strb = 32'h8000_0000;
        for (int w = 0; w < 4; w++) item.data.poison[w] = $urandom_range(0, 9) == 0;
      end
      entry.beats[beat] = item.data;
      wr_items.push_back(item);
    end
    if (entry.around && c.beat_mask != 2'b11) cov_around_single++;
    if (!entry.around) cov_victim++;
  endfunction

  // MAIN LOOP
  commit_t    c;
  line_addr_t candidate;
  bit         wr_on;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rsp_pct=%d", rsp_pct)) rsp_pct = 70;
    if (!$value$plusargs("forward_pct=%d", forward_pct)) forward_pct = 50;
    void'($urandom(seed));
    // Lines of slice 0, as the slice hash routes them
    for (int i = 0; i < Lines; i++) begin
      pool[i] = {24'($urandom), 10'(i << SliceBits)};
      pool[i][SliceBits-1:0] = SliceBits'(slice_hash(pool[i], SliceBits));
    end

    commit       = '0;
    lookup_line  = '0;
    wr_valid     = 1'b0;
    wr_wb        = '0;
    wr_beat      = 1'b0;
    wr           = '0;
    rsp_ready    = 1'b0;
    wb_ready     = 1'b0;
    wb_ack_valid = 1'b0;
    wb_ack       = '0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;

    for (cycle = 0; cycle < Watchdog; cycle++) begin
      automatic bit draining = committed >= Ops;
      @(negedge clk_i);

      commit    = '0;
      candidate = pool[$urandom_range(0, Lines - 1)];
      lookup_line = candidate;
      rsp_ready = draining || $urandom_range(0, 99) < rsp_pct;
      wb_ready  = draining || $urandom_range(0, 9) < 7;

      if (!wr_valid) wr_on = wr_items.size() != 0 && $urandom_range(0, 9) < 7;
      wr_valid = wr_on;
      if (wr_on) begin
        wr_wb   = WB_W'(wr_items[0].index);
        wr_beat = wr_items[0].beat;
        wr      = wr_items[0].data;
      end

      wb_ack_valid = 1'b0;
      foreach (acks[i]) begin
        if (acks[i].due <= cycle) begin
          wb_ack_valid = 1'b1;
          wb_ack.wb    = WB_W'(acks[i].index);
          wb_ack.resp  = acks[i].resp;
          break;
        end
      end

      #1;
      // busy flags: allocated, victims and write-arounds alike, until the B response
      for (int i = 0; i < WBS; i++) begin
        if (wb_busy[i] != (entries[i] != null && !entries[i].acked)) begin
          fail($sformatf("entry %0d busy %0b", i, wb_busy[i]));
        end
      end

      // CAM against the model
      begin
        automatic entry_m entry = entry_of(candidate);
        if (cam.hit != (entry != null)) fail($sformatf("cam hit %0b", cam.hit));
        else if (entry != null) begin
          if (cam.index != WB_W'(entry.index)) fail("cam index");
          if (cam.full_line && (entry.around || entry.got != 2'b11 || entry.acked))
            fail("cam full_line");
          if (cam.full_line && !draining && $urandom_range(0, 99) < forward_pct) begin
            lookup_item_t item;
            item.due   = cycle + LookupDelay;
            item.line  = candidate;
            item.index = entry.index;
            lookups.push_back(item);
          end
        end
        if (free_valid != (lowest_free() >= 0)) fail("free_valid");
        if (free_valid && int'(free_index) != lowest_free()) fail("free_index not the lowest free");
      end

      // commit of this cycle: a forward looked up earlier, else a new write-back
      if (lookups.size() != 0 && lookups[0].due <= cycle) begin
        automatic lookup_item_t item = lookups.pop_front();
        automatic forward_m     f = new();
        automatic int           key = free_key();
        automatic entry_m       entry = entries[item.index];
        if (entry == null || entry.line != item.line) begin
          fail("forward target freed before its commit");
        end else begin
          c = '0;
          c.valid     = 1'b1;
          c.op        = OP_READ;
          c.outcome   = OUT_RD_FORWARD;
          c.line      = item.line;
          c.wb        = WB_W'(item.index);
          c.beat_mask = 2'($urandom_range(1, 3));
          c.crit_beat = (c.beat_mask == 2'b11) ? 1'($urandom) : c.beat_mask[1];
          c.port      = key[7:6];
          c.rb_slot   = key[5:0];
          c.excl      = $urandom_range(0, 9) == 0;
          commit = c;
          f.entry = entry;
          f.mask  = c.beat_mask;
          f.crit  = c.crit_beat;
          f.excl  = c.excl;
          forwards[key] = f;
          if (entry.acked) cov_forward_after_ack++;
          cov_forward++;
        end
      end else if (!draining && free_valid && $urandom_range(0, 9) < 3) begin
        automatic line_addr_t line = pool[$urandom_range(0, Lines-1)];
        if (entry_of(line) == null) begin
          c = '0;
          c.valid = 1'b1;
          c.wb    = free_index;
          if ($urandom_range(0, 2) == 0) begin
            c.op        = OP_WRITE;
            c.outcome   = OUT_WR_AROUND;
            c.line      = line;
            c.beat_mask = 2'($urandom_range(1, 3));
          end else begin
            c.op          = OP_READ;
            c.outcome     = OUT_RD_MISS;
            c.line        = pool[0] ^ 34'h1_0000_0000;
            c.victim      = 1'b1;
            c.victim_line = line;
          end
          commit = c;
          allocate(c);
          committed++;
        end
      end
      #1;

      // read port retries inside the unit
      if (u_dut.drop) cov_send_drop++;
      if (u_dut.forward_go && u_dut.forward_again) cov_forward_again++;

      // handshakes at the coming edge
      if (wr_valid && wr_ready) begin
        automatic wr_item_t item = wr_items.pop_front();
        entries[item.index].got[item.beat] = 1'b1;
        wr_on = 1'b0;
      end

      if (wb_ack_valid) begin
        foreach (acks[i]) begin
          if (acks[i].due <= cycle) begin
            automatic entry_m entry = entries[acks[i].index];
            entry.acked     = 1'b1;
            entry.ack_cycle = cycle;
            if (acks[i].resp[1]) begin
              err_expect.push_back(entry.line);
              cov_b_error++;
            end
            acks.delete(i);
            break;
          end
        end
      end

      if (wb_valid && wb_ready) begin
        automatic entry_m entry = entries[wb.wb];
        if (entry == null || entry.got != 2'b11)
          fail("write-back beat before the line is buffered");
        else begin
          automatic beat_t expected = entry.beats[entry.sent];
          if (wb.line != entry.line) fail("write-back line");
          if (wb.beat != 1'(entry.sent) || wb.last != (entry.sent == 1))
            fail("write-back beat order");
          if (wb.data != expected.data || wb.strb != expected.strb)
            fail("write-back data or strobes");
          if (wb.poison != expected.poison) fail("write-back poison");
          if (wb.poison != 0) cov_poison++;
          entry.sent++;
          if (entry.sent == 2) begin
            ack_item_t item;
            item.due   = cycle + $urandom_range(3, 40);
            item.index = entry.index;
            item.resp  = ($urandom_range(0, 9) == 0) ? RESP_SLVERR : RESP_OKAY;
            acks.push_back(item);
          end
        end
      end

      if (rsp_valid && rsp_ready) begin
        automatic int key = {rsp.port, rsp.slot};
        if (!forwards.exists(key)) fail("forward response for unknown read");
        else begin
          automatic forward_m  f = forwards[key];
          automatic bit        first = f.mask[f.crit] ? f.crit : !f.crit;
          automatic bit        beat = (f.sent == 0) ? first : !first;
          automatic beat_t     expected = f.entry.beats[beat];
          automatic axi_resp_e resp;
          if (expected.poison != 0) resp = RESP_SLVERR;
          else if (f.excl) resp = RESP_EXOKAY;
          else resp = RESP_OKAY;
          if (rsp.beat != beat) fail("forward beat order");
          if (rsp.last != (f.sent == 1 || f.mask != 2'b11)) fail("forward last");
          if (rsp.data != expected.data || rsp.poison != expected.poison) fail("forward data");
          if (rsp.resp != resp) fail("forward response code");
          f.sent++;
          if (rsp.last) forwards.delete(key);
        end
      end

      if (err_evt.valid) begin
        if (err_expect.size() == 0) fail("unexpected error event");
        else begin
          automatic line_addr_t line = err_expect.pop_front();
          if (err_evt.kind != ERR_WB_RESP || err_evt.line != line) fail("error event fields");
        end
      end

      for (int i = 0; i < WBS; i++) begin
        if (freed[i]) begin
          if (entries[i] == null || !entries[i].acked)
            fail($sformatf("entry %0d freed before its B response", i));
          else entries[i] = null;
        end
      end

      if (draining && busy_entries() == 0 && forwards.num() == 0 && lookups.size() == 0) break;
    end

    if (cycle >= Watchdog) fail("watchdog: entries still busy");
    if (err_expect.size() != 0) fail("missing error events");
    $display("ops %0d, cycles %0d", committed, cycle);
    $display(
      "coverage: victim %0d around_single %0d forward %0d forward_after_ack %0d b_error %0d poison %0d",
      cov_victim, cov_around_single, cov_forward, cov_forward_after_ack, cov_b_error, cov_poison);
    $display("coverage: send_drop %0d forward_again %0d", cov_send_drop, cov_forward_again);
    if (cov_victim == 0 || cov_around_single == 0 || cov_forward == 0 || cov_forward_after_ack == 0 ||
        cov_b_error == 0 || cov_poison == 0 || cov_send_drop == 0 || cov_forward_again == 0) begin
      fail("a required case was not reached");
    end
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
