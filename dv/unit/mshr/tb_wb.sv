// Random unit test of slc_wb: victims, write-arounds with strobes, forwarding and B errors.
module tb_wb;
  import slc_pkg::*;

  localparam int unsigned Lines = 24;
  localparam int unsigned Ops = 3000;
  localparam int unsigned Watchdog = 200000;
  localparam int unsigned LookupDelay = 4;  // T1 lookup to commit_i, unstalled
  localparam int unsigned SliceBits = 3;
  localparam int unsigned AckToFree = 7;  // B response to the earliest freed_o
  localparam int unsigned PatternCycles = 150;  // cycles of each wb_ready pattern

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;  // falls at time zero, so the reset leaf sees an edge

  always #5 clk_i = !clk_i;

  // DUT
  line_addr_t      lookup_line;
  wb_cam_t         cam;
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
    int         forwarded;
    int         last_finish;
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
    bit         stalled;  // held in T3 or T4 for a while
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
  int hot_lines;
  int ready_mode;  // 0 random, 1 every 5-cycle pattern in turn
  int rate_lines;
  int cov_not_youngest, cov_release_late, cov_commit_at_finish, cov_both_generations;
  int cov_drop_behind, cov_drop_retry, cov_drop_head, cov_drop_beat1, cov_discard;
  int cov_alloc_after_free, cov_forward_at_release, cov_forward_cancelled;
  int ready_cycles, beats_taken;

  // FORWARD GENERATIONS
  // An entry frees only when no generation it took a forward in is open. New forwards join
  // the current generation. When the older generation has no open forward left, its flags
  // clear and the current generation becomes the older one, holding every open forward.
  bit          m_current;
  int          m_older_left;
  bit [1:0]    m_flags [WBS];
  bit [WBS-1:0] want_freed;     // releases expected in this cycle, decided in the one before
  bit [WBS-1:0] want_next;
  int          forward_entry;  // entry of the forward committed in this cycle, or -1

  // RATE PHASE
  // With wb_ready high and lines completing back to back, every beat leaves one cycle after
  // the one before.
  int          rate_allocated;
  int          rate_beats;
  int          rate_last;

  // FREE VECTOR
  // The bench keeps the free entries as the tag pipeline does: an entry released in cycle c
  // can be allocated from cycle c + 1, and one released in the cycle of a forward to it stays
  // taken. An entry released in the cycle before is chosen first, now and then.
  int freed_at [WBS];

  // CAM answer expected in the next cycle
  bit       exp_hit;
  int       exp_index;
  bit       exp_full_ok;  // full_line may be set
  line_addr_t exp_line;

  function automatic void fail(string msg);
    errors++;
    $display("%%Error: cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic entry_m entry_of(line_addr_t line);
    foreach (entries[i]) if (entries[i] != null && entries[i].line == line) return entries[i];
    return null;
  endfunction

  function automatic int pick_free();
    int free[$];
    foreach (entries[i]) begin
      if (entries[i] == null) begin
        if (freed_at[i] == cycle - 1 && $urandom_range(0, 1) == 0) return i;
        free.push_back(i);
      end
    end
    if (free.size() == 0) return -1;
    return free[$urandom_range(0, free.size()-1)];
  endfunction

  // Every output comes from a register or a RAM read port, so none changes when the inputs do
  function automatic logic [1023:0] outputs();
    return {cam, freed, wr_ready, rsp_valid, rsp, wb_valid, wb, err_evt, wb_busy};
  endfunction

  function automatic int busy_entries();
    int busy = 0;
    foreach (entries[i]) if (entries[i] != null) busy++;
    return busy;
  endfunction

  function automatic int open_forwards(int index);
    int open = 0;
    foreach (forwards[key]) if (forwards[key].entry.index == index) open++;
    return open;
  endfunction

  function automatic bit rate_phase();
    return rate_beats < 2 * rate_lines;
  endfunction

  function automatic bit ready_now();
    int pattern;
    if (ready_mode == 0) return $urandom_range(0, 9) < 7;
    pattern = (cycle / PatternCycles) % 32;
    return pattern[cycle%5];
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
    if (freed_at[c.wb] == cycle - 1) cov_alloc_after_free++;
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
    rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("rsp_pct=%d", rsp_pct)) rsp_pct = 70;
    if (!$value$plusargs("forward_pct=%d", forward_pct)) forward_pct = 50;
    if (!$value$plusargs("hot_lines=%d", hot_lines)) hot_lines = 0;
    if (!$value$plusargs("ready_mode=%d", ready_mode)) ready_mode = 0;
    if (!$value$plusargs("rate_lines=%d", rate_lines)) rate_lines = 0;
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
    m_current    = 1'b0;
    m_older_left = 0;
    foreach (m_flags[i]) m_flags[i] = '0;
    foreach (freed_at[i]) freed_at[i] = -2;
    want_freed   = '0;
    exp_hit      = 1'b0;
    rate_beats   = 0;
    rate_last    = -1;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);  // the unit's own reset leaf releases a cycle later

    for (cycle = 0; cycle < Watchdog; cycle++) begin
      automatic bit draining = committed >= Ops;
      automatic logic [1023:0] registered;
      automatic bit stalled = 1'b0;
      automatic bit early;  // a held forward leaves T4 just before its entry's release
      @(negedge clk_i);
      registered = outputs();

      commit = '0;
      forward_entry = -1;
      foreach (lookups[i]) stalled |= lookups[i].stalled;
      candidate = pool[$urandom_range(0, (hot_lines != 0 ? hot_lines : Lines) - 1)];
      lookup_line = candidate;
      rsp_ready = draining || $urandom_range(0, 99) < rsp_pct;
      wb_ready  = draining || rate_phase() || ready_now();

      if (rate_phase()) wr_on = wr_items.size() != 0;
      else if (!wr_valid) wr_on = wr_items.size() != 0 && $urandom_range(0, 9) < 7;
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
      if (outputs() !== registered) fail("an output changed with the inputs of its cycle");

      // busy flags: allocated, victims and write-arounds alike, until the B response
      for (int i = 0; i < WBS; i++) begin
        if (wb_busy[i] != (entries[i] != null && !entries[i].acked)) begin
          fail($sformatf("entry %0d busy %0b", i, wb_busy[i]));
        end
      end

      // CAM answer to the lookup of the previous cycle. A read that finds the full line is
      // committed as a forward three cycles later, or later still when held in T3 or T4, which
      // holds the ops behind it as well.
      if (cam.hit != exp_hit) fail($sformatf("cam hit %0b", cam.hit));
      else if (exp_hit) begin
        if (int'(cam.index) != exp_index) fail("cam index");
        if (cam.full_line && !exp_full_ok) fail("cam full_line");
        if (cam.full_line && !stalled && !draining && !rate_phase() && $urandom_range(
            0, 99
          ) < forward_pct) begin
          lookup_item_t item;
          item.stalled = $urandom_range(0, 9) == 0;
          item.due     = cycle + LookupDelay - 1 + (item.stalled ? $urandom_range(2, 12) : 0);
          item.line    = exp_line;
          item.index   = exp_index;
          lookups.push_back(item);
        end
      end
      begin
        automatic entry_m entry = entry_of(candidate);
        exp_hit     = entry != null && !freed[entry.index];
        exp_index   = exp_hit ? entry.index : 0;
        exp_full_ok = exp_hit && !entry.around && entry.got == 2'b11 && !entry.acked;
        exp_line    = candidate;
      end

      // commit of this cycle: a forward that is due, else a new write-back. A held forward
      // whose entry is released now may commit in this cycle, as one that left T4 before the
      // release was seen.
      early = lookups.size() != 0 && lookups[0].stalled && freed[lookups[0].index] &&
              $urandom_range(0, 1) == 0;
      if (lookups.size() != 0 && (lookups[0].due <= cycle || early)) begin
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
          forward_entry = item.index;
          entry.forwarded++;
          if (entry.acked) cov_forward_after_ack++;
          if (freed[item.index]) cov_forward_at_release++;
          cov_forward++;
        end
      end else if (rate_phase() && rate_allocated < rate_lines) begin
        automatic int index = pick_free();
        if (index >= 0) begin
          c = '0;
          c.valid       = 1'b1;
          c.wb          = WB_W'(index);
          c.op          = OP_READ;
          c.outcome     = OUT_RD_MISS;
          c.line        = pool[0] ^ 34'h1_0000_0000;
          c.victim      = 1'b1;
          c.victim_line = pool[rate_allocated];
          commit = c;
          allocate(c);
          committed++;
          rate_allocated++;
        end
      end else if (!draining && !rate_phase() && $urandom_range(0, 9) < 3) begin
        automatic line_addr_t line = pool[$urandom_range(0, Lines-1)];
        automatic int index = pick_free();
        if (index >= 0 && entry_of(line) == null) begin
          c = '0;
          c.valid = 1'b1;
          c.wb    = WB_W'(index);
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

      // The tag pipeline parks a read that sees the release of its entry before it commits
      for (int i = lookups.size() - 1; i >= 0; i--) begin
        if (freed[lookups[i].index]) begin
          lookups.delete(i);
          cov_forward_cancelled++;
        end
      end
      #1;

      // Releases of the next cycle: an entry ready in this one, by the flags before this
      // cycle's generation step
      for (int i = 0; i < WBS; i++) begin
        want_next[i] = entries[i] != null && entries[i].acked &&
                       cycle + 1 >= entries[i].ack_cycle + AckToFree && m_flags[i] == '0 &&
                       forward_entry != i && !freed[i];
      end

      // read port retries inside the unit
      if (u_dut.drop) cov_send_drop++;
      if (u_dut.forward_go && u_dut.forward_again) cov_forward_again++;
      if (u_dut.drop && u_dut.send_go) cov_drop_behind++;
      if (u_dut.drop && u_dut.land_retry_q) cov_drop_retry++;
      if (u_dut.drop_at_head) cov_drop_head++;
      if (u_dut.drop && !u_dut.land_retry_q && u_dut.land_beat_q) cov_drop_beat1++;
      if (u_dut.land_valid_q && u_dut.discard_q) cov_discard++;
      if (wb_ready) ready_cycles++;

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
        beats_taken++;
        if (rate_phase()) begin
          if (rate_last >= 0 && cycle != rate_last + 1) begin
            fail($sformatf(
                 "rate phase: beat %0d left %0d cycles after the one before",
                 rate_beats,
                 cycle - rate_last
                 ));
          end
          rate_last = cycle;
          rate_beats++;
        end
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
          if (rsp.last) begin
            forwards.delete(key);
            f.entry.last_finish = cycle;
            if (open_forwards(f.entry.index) != 0) cov_not_youngest++;
            if (forward_entry == f.entry.index) cov_commit_at_finish++;
          end
        end
      end

      // generation step
      begin
        automatic int finished = (rsp_valid && rsp_ready && rsp.last) ? 1 : 0;
        if (forward_entry >= 0) m_flags[forward_entry][m_current] = 1'b1;
        if (m_older_left == 0) begin
          foreach (m_flags[i]) m_flags[i][!m_current] = 1'b0;
          m_older_left = forwards.num();
          m_current    = !m_current;
        end else begin
          m_older_left -= finished;
        end
        foreach (m_flags[i]) if (entries[i] != null && m_flags[i] == 2'b11) cov_both_generations++;
      end

      if (err_evt.valid) begin
        if (err_expect.size() == 0) fail("unexpected error event");
        else begin
          automatic line_addr_t line = err_expect.pop_front();
          if (err_evt.kind != ERR_WB_RESP || err_evt.line != line) fail("error event fields");
        end
      end

      for (int i = 0; i < WBS; i++) begin
        if (freed[i] != want_freed[i]) begin
          fail($sformatf("entry %0d freed %b, model %b", i, freed[i], want_freed[i]));
        end
        if (freed[i]) begin
          if (entries[i] == null || !entries[i].acked)
            fail($sformatf("entry %0d freed before its B response", i));
          else if (forward_entry != i) begin
            if (entries[i].forwarded != 0 &&
                cycle > entries[i].ack_cycle + AckToFree && cycle > entries[i].last_finish + 1)
              cov_release_late++;
            entries[i] = null;
            freed_at[i] = cycle;
          end
        end
      end
      want_freed = want_next;

      if (draining && busy_entries() == 0 && forwards.num() == 0 && lookups.size() == 0) break;
    end

    if (cycle >= Watchdog) fail("watchdog: entries still busy");
    if (err_expect.size() != 0) fail("missing error events");
    $display("ops %0d, cycles %0d", committed, cycle);
    $display(
      "coverage: victim %0d around_single %0d forward %0d forward_after_ack %0d b_error %0d poison %0d",
      cov_victim, cov_around_single, cov_forward, cov_forward_after_ack, cov_b_error, cov_poison);
    $display("coverage: send_drop %0d forward_again %0d", cov_send_drop, cov_forward_again);
    $display(
      "coverage: not_youngest %0d release_late %0d commit_at_finish %0d both_generations %0d",
      cov_not_youngest, cov_release_late, cov_commit_at_finish, cov_both_generations);
    $display("coverage: drop_behind %0d drop_retry %0d drop_head %0d drop_beat1 %0d discard %0d",
             cov_drop_behind, cov_drop_retry, cov_drop_head, cov_drop_beat1, cov_discard);
    $display("wb_ready high in %0d cycles, %0d beats taken", ready_cycles, beats_taken);
    $display("coverage: alloc_after_free %0d forward_at_release %0d forward_cancelled %0d",
             cov_alloc_after_free, cov_forward_at_release, cov_forward_cancelled);
    if (cov_victim == 0 || cov_around_single == 0 || cov_forward == 0 || cov_forward_after_ack == 0 ||
        cov_b_error == 0 || cov_poison == 0 || cov_send_drop == 0 || cov_forward_again == 0 ||
        cov_alloc_after_free == 0 || cov_forward_at_release == 0) begin
      fail("a required case was not reached");
    end
    if (hot_lines != 0 && (cov_not_youngest == 0 || cov_release_late == 0 ||
                           cov_commit_at_finish == 0 || cov_both_generations == 0)) begin
      fail("a required forward generation case was not reached");
    end
    if (ready_mode != 0 && (cov_drop_behind == 0 || cov_drop_retry == 0 || cov_drop_head == 0 ||
                            cov_drop_beat1 == 0 || cov_discard == 0)) begin
      fail("a required backpressure case was not reached");
    end
    if (rate_beats < 2 * rate_lines) fail("rate phase did not finish");
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
