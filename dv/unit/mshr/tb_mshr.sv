// Random unit test of slc_mshr against a line-level model of misses, merges, fills and installs.
module tb_mshr;
  import slc_pkg::*;

  localparam int unsigned Lines = 8;
  localparam int unsigned Ops = 6000;
  localparam int unsigned Watchdog = 400000;
  localparam int unsigned MarkSettle = 2 * MSHRS + 2;  // cycles from a mark until every entry is compared

  logic clk_i = 1'b0;
  logic rst_ni = 1'b1;  // falls at time zero, so the reset leaf sees an edge

  always #5 clk_i = !clk_i;

  // DUT
  line_addr_t        lookup_line;
  logic [SET_W-1:0]  lookup_set;
  mshr_cam_t         cam;
  commit_t           commit;
  logic              install_valid;
  logic              install_ready;
  install_req_t      install;
  logic [MSHRS-1:0]  freed;
  logic              merge_valid;
  logic              merge_ready;
  logic [MSHR_W-1:0] merge_mshr;
  logic              merge_beat;
  beat_t             merge;
  logic              inst_rd_valid;
  logic              inst_rd_ready;
  logic [MSHR_W-1:0] inst_rd_mshr;
  logic              inst_rd_beat;
  logic              inst_rd_data_valid;
  beat_t             inst_rd_data;
  logic              rsp_valid;
  logic              rsp_ready;
  rd_rsp_t           rsp;
  logic              fill_req_valid;
  logic              fill_req_ready;
  fill_req_t         fill_req;
  logic              fill_valid;
  fill_beat_t        fill;
  err_evt_t          err_evt;

  logic              flush_mark;
  flush_cmd_t        flush_sel;
  logic [MSHRS-1:0]  mshr_marked;

  slc_mshr #(
    .NUM_PORTS (4),
    .SLICE_BITS(0)
  ) u_dut (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .lookup_line_i       (lookup_line),
    .lookup_set_i        (lookup_set),
    .cam_o               (cam),
    .commit_i            (commit),
    .install_valid_o     (install_valid),
    .install_ready_i     (install_ready),
    .install_o           (install),
    .freed_o             (freed),
    .merge_valid_i       (merge_valid),
    .merge_ready_o       (merge_ready),
    .merge_mshr_i        (merge_mshr),
    .merge_beat_i        (merge_beat),
    .merge_i             (merge),
    .inst_rd_valid_i     (inst_rd_valid),
    .inst_rd_ready_o     (inst_rd_ready),
    .inst_rd_mshr_i      (inst_rd_mshr),
    .inst_rd_beat_i      (inst_rd_beat),
    .inst_rd_data_valid_o(inst_rd_data_valid),
    .inst_rd_data_o      (inst_rd_data),
    .rsp_valid_o         (rsp_valid),
    .rsp_ready_i         (rsp_ready),
    .rsp_o               (rsp),
    .fill_req_valid_o    (fill_req_valid),
    .fill_req_ready_i    (fill_req_ready),
    .fill_req_o          (fill_req),
    .fill_valid_i        (fill_valid),
    .fill_i              (fill),
    .err_evt_o           (err_evt),
    .flush_mark_i        (flush_mark),
    .flush_sel_i         (flush_sel),
    .mshr_marked_o       (mshr_marked)
  );

  // MODEL
  class entry_m;
    int              index;
    line_addr_t      line;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
    logic [PART_W-1:0] part;
    bit              noalloc;
    bit              marked;
    bit              open = 1;
    bit              requested;
    bit              installing;
    bit              installed;
    bit              dropped;
    bit              dirty;
    bit              crit;
    int              owed;
    int              targets;
    bit [1:0]        filled;
    bit [1:0]        inst_read;
    bit              error;
    axi_resp_e       error_resp;
    bit [511:0]      fill_data;
    bit [7:0]        fill_poison;
    bit [511:0]      write_data;
    bit [63:0]       written;
    bit [7:0]        write_poison;
    bit [7:0]        covered;

    // Writes in commit order after the fill: a word takes the poison of a write that covers it
    // whole, and any other write that touches it can only add poison.
    function void apply_write(bit beat, bit [255:0] data, bit [31:0] strb, bit [3:0] poison);
      for (int b = 0; b < 32; b++) begin
        if (strb[b]) begin
          write_data[(beat*32+b)*8+:8] = data[b*8+:8];
          written[beat*32+b] = 1'b1;
        end
      end
      for (int w = 0; w < 4; w++) begin
        if (&strb[w*8+:8]) begin
          write_poison[beat*4+w] = poison[w];
          covered[beat*4+w] = 1'b1;
        end else if (|strb[w*8+:8]) write_poison[beat*4+w] |= poison[w];
      end
    endfunction

    function bit [255:0] beat_data(bit beat);
      for (int b = 0; b < 32; b++) begin
        int n = beat * 32 + b;
        beat_data[b*8+:8] = written[n] ? write_data[n*8+:8] : fill_data[n*8+:8];
      end
    endfunction

    function bit [3:0] beat_poison(bit beat, bit install);
      for (int w = 0; w < 4; w++) begin
        int n = beat * 4 + w;
        beat_poison[w] = write_poison[n] | (!covered[n] && fill_poison[n]) |
                         (install && error && !covered[n]);
      end
    endfunction
  endclass

  class target_m;
    entry_m     entry;
    int         key;
    bit [1:0]   mask;
    bit         crit;
    bit         excl;
    int         sent;
  endclass

  typedef struct {
    int          due;
    int          index;
    bit          beat;
    bit [255:0]  data;
    bit [3:0]    poison;
    axi_resp_e   resp;
  } fill_item_t;

  typedef struct {
    int          index;
    bit          beat;
    bit [255:0]  data;
    bit [31:0]   strb;
    bit [3:0]    poison;
  } merge_item_t;

  typedef struct {
    int          due;
    int          index;
    bit          beat;
    bit [255:0]  data;
    bit [3:0]    poison;
  } inst_item_t;

  entry_m      entries [MSHRS];
  target_m     targets [int];
  line_addr_t  pool [Lines];
  fill_item_t  fills [$];
  merge_item_t merges [$];
  inst_item_t  inst_reads [$];
  inst_item_t  inst_expect [$];
  inst_item_t  landed;  // install read that lost the port to a merge
  bit          land_on;
  int          install_due [$];
  int          install_index [$];
  entry_m      err_expect [$];

  int cycle;
  int errors;
  int seed;
  int committed;
  int error_pct;
  bit fill_burst;  // fill beats held back and delivered in trains
  int merge_tenths;
  int inst_tenths;

  // coverage of the cases the brief names
  int cov_rd_merge, cov_wr_merge, cov_targets_full, cov_noalloc, cov_single_beat;
  int cov_merge_before_fill, cov_merge_after_fill, cov_reverse_fill;
  int cov_error_drop, cov_error_dirty, cov_closed_realloc, cov_poison_rsp, cov_merge_withdraw;
  int cov_rsp_drop;
  int cov_fill_train, cov_merge_held, cov_inst_held_fill, cov_inst_held_merge, cov_port_contest;
  int cov_alloc_after_free, cov_inst_landed, cov_land_held, cov_merge_at_take, cov_after_take;
  int fill_run;
  bit fill_last;  // a fill beat arrived in the previous cycle and has the line buffer port now

  // A response beat that lands on a held output is dropped and read again
  always @(posedge clk_i) begin
    if (rst_ni && u_dut.u_buf.drop) cov_rsp_drop++;
  end
  int cov_marked;
  int cov_marked_install;
  int cov_release_merge;
  int cov_park;
  bit [MSHRS-1:0] named_last;  // entries that the previous cycle's commit named
  int last_mark = -int'(MarkSettle);

  function automatic void fail(string msg);
    errors++;
    $display("%%Error: cycle %0d: %s", cycle, msg);
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  function automatic entry_m open_entry(line_addr_t line);
    foreach (entries[i]) begin
      if (entries[i] != null && entries[i].open && entries[i].line == line) return entries[i];
    end
    return null;
  endfunction

  function automatic int busy_entries();
    int busy = 0;
    foreach (entries[i]) if (entries[i] != null) busy++;
    return busy;
  endfunction

  // FREE VECTOR
  // The bench keeps the free entries as the tag pipeline does: an entry released in cycle c
  // can be allocated from cycle c + 1, and one released in the cycle of a read merge into it
  // stays taken. An entry released in the cycle before is chosen first, now and then.
  int freed_at[MSHRS];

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

  function automatic bit [WAYS-1:0] pending_ways(logic [SET_W-1:0] set);
    bit [WAYS-1:0] ways = '0;
    foreach (entries[i]) begin
      if (entries[i] != null && entries[i].open && !entries[i].noalloc && entries[i].set == set) begin
        ways[entries[i].way] = 1'b1;
      end
    end
    return ways;
  endfunction

  function automatic int free_key();
    int key;
    do key = $urandom_range(0, 255); while (targets.exists(key));
    return key;
  endfunction

  // STIMULUS HELPERS
  function automatic void add_target(entry_m entry, commit_t c);
    target_m t = new();
    t.entry = entry;
    t.key   = {c.port, c.rb_slot};
    t.mask  = c.beat_mask;
    t.crit  = c.crit_beat;
    t.excl  = c.excl;
    targets[t.key] = t;
    entry.targets++;
    if (c.beat_mask != 2'b11) cov_single_beat++;
  endfunction

  function automatic commit_t read_fields(commit_t c);
    int key = free_key();
    c.beat_mask = 2'($urandom_range(1, 3));
    c.crit_beat = (c.beat_mask == 2'b11) ? 1'($urandom) : c.beat_mask[1];
    c.port      = key[7:6];
    c.rb_slot   = key[5:0];
    c.excl      = $urandom_range(0, 9) == 0;
    return c;
  endfunction

  function automatic void write_fields(commit_t c, entry_m entry);
    for (int beat = 0; beat < 2; beat++) begin
      if (c.beat_mask[beat]) begin
        merge_item_t m;
        m.index = entry.index;
        m.beat  = 1'(beat);
        m.data  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
        case ($urandom_range(
          0, 3
        ))
          0: m.strb = 32'hFF << (8 * $urandom_range(0, 3));
          1: m.strb = 32'h0F << (4 * $urandom_range(0, 7));
          2: m.strb = 32'hFFFF_FFFF;
          default: m.strb = $urandom;
        endcase
        if (m.strb == '0) m.strb = 32'h1;
        for (int w = 0; w < 4; w++) m.poison[w] = $urandom_range(0, 9) == 0;
        merges.push_back(m);
        entry.apply_write(m.beat, m.data, m.strb, m.poison);
        entry.owed++;
      end
    end
    entry.dirty = 1'b1;
  endfunction

  // One op per cycle as the tag pipeline would commit it. An op that would park on an entry
  // commits its park now and then, and is dropped otherwise.
  function automatic commit_t pick_op(line_addr_t line);
    commit_t c = '0;
    entry_m  entry = open_entry(line);
    bit      write = $urandom_range(0, 9) < 4;
    c.line = line;
    c.set  = line[SET_W-1:0];
    c.part = 4'($urandom);
    c.op   = write ? OP_WRITE : OP_READ;
    if (entry != null) begin
      // The tag pipeline may hold a taken install while ops on its line commit
      if (entry.installing && $urandom_range(0, 1) == 0) return '0;
      if (entry.installing) cov_after_take++;
      c.mshr = MSHR_W'(entry.index);
      if (!write) begin
        if (entry.targets == MSHR_TARGETS) begin
          cov_targets_full++;
          if ($urandom_range(0, 3) != 0) return '0;
          c.valid   = 1'b1;
          c.outcome = OUT_PARK;
          return c;
        end
        c = read_fields(c);
        c.valid   = 1'b1;
        c.outcome = OUT_RD_MERGE;
      end else begin
        if (entry.targets != 0 || entry.noalloc) begin
          if ($urandom_range(0, 3) != 0) return '0;
          c.valid   = 1'b1;
          c.outcome = OUT_PARK;
          return c;
        end
        c.valid     = 1'b1;
        c.outcome   = OUT_WR_MERGE;
        c.beat_mask = 2'($urandom_range(1, 3));
      end
      return c;
    end
    begin
      int index = pick_free();
      if (index < 0) return '0;
      c.valid = 1'b1;
      c.mshr  = MSHR_W'(index);
    end
    if (!write) begin
      c = read_fields(c);
      c.outcome = ($urandom_range(0, 3) == 0) ? OUT_RD_MISS_NOALLOC : OUT_RD_MISS;
    end else begin
      c.outcome   = OUT_WR_MISS_PARTIAL;
      c.beat_mask = 2'($urandom_range(1, 3));
    end
    if (c.outcome != OUT_RD_MISS_NOALLOC) begin
      bit [WAYS-1:0] busy = pending_ways(c.set);
      if (&busy) return '0;
      do c.way = 4'($urandom); while (busy[c.way]);
    end
    return c;
  endfunction

  function automatic void take_commit(commit_t c);
    entry_m entry;
    if (!c.valid) return;
    committed++;
    case (c.outcome)
      OUT_RD_MISS, OUT_RD_MISS_NOALLOC, OUT_WR_MISS_PARTIAL: begin
        foreach (entries[i]) begin
          if (entries[i] != null && !entries[i].open && entries[i].line == c.line)
            cov_closed_realloc++;
        end
        if (freed_at[c.mshr] == cycle - 1) cov_alloc_after_free++;
        entry = new();
        entry.index   = c.mshr;
        entry.line    = c.line;
        entry.set     = c.set;
        entry.way     = c.way;
        entry.part    = c.part;
        entry.noalloc = c.outcome == OUT_RD_MISS_NOALLOC;
        entry.crit    = (c.outcome == OUT_WR_MISS_PARTIAL) ? 1'b0 : c.crit_beat;
        entries[c.mshr] = entry;
        if (entry.noalloc) cov_noalloc++;
        if (c.outcome == OUT_WR_MISS_PARTIAL) write_fields(c, entry);
        else add_target(entry, c);
      end
      OUT_RD_MERGE: begin
        cov_rd_merge++;
        add_target(entries[c.mshr], c);
      end
      OUT_WR_MERGE: begin
        cov_wr_merge++;
        if (entries[c.mshr].filled == 2'b11 && entries[c.mshr].owed == 0) cov_merge_withdraw++;
        write_fields(c, entries[c.mshr]);
      end
      OUT_INSTALL, OUT_INSTALL_DROP: begin
        entry = entries[c.mshr];
        entry.open      = 1'b0;
        entry.installed = 1'b1;
        entry.dropped   = c.outcome == OUT_INSTALL_DROP;
        if (!entry.dropped) begin
          bit first = 1'($urandom);
          for (int k = 0; k < 2; k++) begin
            inst_item_t item;
            item.index = entry.index;
            item.beat  = first ^ 1'(k);
            inst_reads.push_back(item);
          end
        end
      end
      default: ;
    endcase
  endfunction

  function automatic void schedule_fill(int index);
    entry_m entry = entries[index];
    bit     first = ($urandom_range(0, 3) == 0) ? !entry.crit : entry.crit;
    int     due = fill_burst ? (cycle / 64 + 1) * 64 : cycle + $urandom_range(2, 40);
    bit     failing = $urandom_range(0, 99) < error_pct;
    if (first != entry.crit) cov_reverse_fill++;
    for (int k = 0; k < 2; k++) begin
      fill_item_t item;
      item.due   = due + (fill_burst ? 0 : k * $urandom_range(0, 4));
      item.index = index;
      item.beat  = first ^ 1'(k);
      item.data  = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      for (int w = 0; w < 4; w++) item.poison[w] = $urandom_range(0, 19) == 0;
      item.resp = RESP_OKAY;
      if (failing && (k == 1 || $urandom_range(0, 1) == 0)) begin
        item.resp = $urandom_range(0, 1) ? RESP_SLVERR : RESP_DECERR;
      end
      fills.push_back(item);
    end
  endfunction

  // CHECKS
  // The CAM answers in the next cycle, from the entries as they are before this cycle's commit
  // and without those released now.
  mshr_cam_t cam_expect;

  function automatic mshr_cam_t cam_answer();
    mshr_cam_t answer = '0;
    foreach (entries[i]) begin
      automatic entry_m entry = entries[i];
      if (entry == null || !entry.open || freed[i]) continue;
      if (entry.set == lookup_set && !entry.noalloc) answer.fill_pending[entry.way] = 1'b1;
      if (entry.line == lookup_line) begin
        answer.hit          = 1'b1;
        answer.index        = MSHR_W'(i);
        answer.has_reads    = entry.targets != 0;
        answer.targets_full = entry.targets == MSHR_TARGETS;
        answer.noalloc      = entry.noalloc;
      end
    end
    return answer;
  endfunction

  task automatic check_cam();
    if (cam.hit != cam_expect.hit) begin
      fail($sformatf("cam hit %0b, expected %0b", cam.hit, cam_expect.hit));
    end else if (cam.hit) begin
      if (cam.index != cam_expect.index) fail("cam index");
      if (cam.has_reads != cam_expect.has_reads) fail("cam has_reads");
      if (cam.targets_full != cam_expect.targets_full) fail("cam targets_full");
      if (cam.noalloc != cam_expect.noalloc) fail("cam noalloc");
    end
    if (cam.fill_pending != cam_expect.fill_pending) fail("cam fill_pending");
  endtask

  // Every output comes from a register, so none changes when the inputs do
  function automatic logic [2047:0] outputs();
    return {
      cam,
      install_valid,
      install,
      freed,
      merge_ready,
      inst_rd_ready,
      inst_rd_data_valid,
      inst_rd_data,
      rsp_valid,
      rsp,
      fill_req_valid,
      fill_req,
      err_evt,
      mshr_marked
    };
  endfunction

  task automatic check_response();
    target_m   t;
    entry_m    entry;
    bit        first;
    bit        beat;
    bit [3:0]  poison;
    axi_resp_e resp;
    int        key = {rsp.port, rsp.slot};
    if (!targets.exists(key)) begin
      fail($sformatf("response for unknown target %0d", key));
      return;
    end
    t     = targets[key];
    entry = t.entry;
    first = t.mask[t.crit] ? t.crit : !t.crit;
    beat  = (t.sent == 0) ? first : !first;
    if (entry.filled != 2'b11 || entry.owed != 0) fail("response before fill and merges");
    if (rsp.beat != beat) fail($sformatf("target %0d beat %0d, expected %0d", key, rsp.beat, beat));
    if (rsp.last != (t.sent == 1 || t.mask != 2'b11)) fail("response last");
    if (rsp.data != entry.beat_data(beat)) fail($sformatf("target %0d data beat %0d", key, beat));
    poison = entry.beat_poison(beat, 1'b0);
    if (rsp.poison != poison)
      fail($sformatf("target %0d poison %b, expected %b", key, rsp.poison, poison));
    if (entry.error) resp = entry.error_resp;
    else if (poison != 0) resp = RESP_SLVERR;
    else if (t.excl) resp = RESP_EXOKAY;
    else resp = RESP_OKAY;
    if (poison != 0 && !entry.error) cov_poison_rsp++;
    if (rsp.resp != resp) fail($sformatf("target %0d resp %0d, expected %0d", key, rsp.resp, resp));
    t.sent++;
    if (rsp.last) targets.delete(key);
  endtask

  // Flush marks, from the selector table of the maintenance specification
  function automatic bit flush_selects(flush_cmd_t cmd, entry_m entry);
    case (cmd.sel)
      SEL_PART:  return entry.part == cmd.part;
      SEL_RANGE: return entry.line >= cmd.base && entry.line - cmd.base < cmd.lines;
      SEL_WAY:   return cmd.ways[entry.way];
      default:   return 1'b0;
    endcase
  endfunction

  function automatic flush_cmd_t random_selector();
    flush_cmd_t cmd;
    cmd       = '0;
    cmd.op    = flush_op_e'($urandom_range(1, 3));
    cmd.sel   = flush_sel_e'($urandom_range(0, 3));
    cmd.part  = 4'($urandom);
    cmd.ways  = 16'($urandom) & 16'($urandom);
    cmd.base  = pool[$urandom_range(0, Lines - 1)] - line_addr_t'($urandom_range(0, 3));
    cmd.lines = ($urandom_range(0, 3) == 0) ? line_count_t'(1) << LA_W : line_count_t'($urandom_range(0, 8));
    return cmd;
  endfunction

  // Marks may show late while the entries are being compared after a mark, but never wrongly
  task automatic check_marks();
    automatic bit settled = cycle >= last_mark + int'(MarkSettle);
    for (int i = 0; i < MSHRS; i++) begin
      automatic bit expected = entries[i] != null && entries[i].marked;
      if (settled ? mshr_marked[i] != expected : mshr_marked[i] && !expected) begin
        fail($sformatf("entry %0d mark %0d", i, mshr_marked[i]));
      end
    end
  endtask

  // The flush engine reads the mark of an installing entry in the cycle of its install commit
  task automatic check_install_mark(commit_t op);
    automatic entry_m entry;
    if (!op.valid || op.op != OP_INSTALL) return;
    entry = entries[op.mshr];
    if (entry == null) return;
    if (mshr_marked[op.mshr] != entry.marked) begin
      fail($sformatf("entry %0d mark %0d at its install commit", op.mshr, mshr_marked[op.mshr]));
    end
    if (entry.marked && cycle < last_mark + int'(MarkSettle)) cov_marked_install++;
  endtask

  task automatic check_retire(int index);
    entry_m entry = entries[index];
    if (entry == null) begin
      fail($sformatf("entry %0d freed while free", index));
      return;
    end
    if (entry.filled != 2'b11 || entry.owed != 0) fail("retired before fill and merges");
    if (!entry.noalloc && !entry.installed) fail("retired before install");
    if (entry.installed && !entry.dropped && entry.inst_read != 2'b11)
      fail("retired before install reads");
    // A read merge committed in the cycle of the release keeps the entry, closed, for its target
    if (commit.valid && commit.outcome == OUT_RD_MERGE && int'(commit.mshr) == index) begin
      if (!entry.noalloc) fail("read merge into a released allocating entry");
      entry.open = 1'b0;
      cov_release_merge++;
      return;
    end
    entries[index] = null;
  endtask

  // MAIN LOOP
  commit_t     op;
  line_addr_t  candidate;
  bit merge_on, inst_on;

  initial begin
    rst_ni = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("error_pct=%d", error_pct)) error_pct = 20;
    fill_burst   = $test$plusargs("fill_burst");
    merge_tenths = fill_burst ? 9 : 6;
    inst_tenths  = fill_burst ? 9 : 7;
    void'($urandom(seed));
    // two tags in each of four sets, so lines share sets and fill-pending ways matter
    for (int i = 0; i < Lines; i++) pool[i] = {22'($urandom), 2'(i / 4), 10'(i % 4)};

    commit        = '0;
    lookup_line   = '0;
    lookup_set    = '0;
    install_ready = 1'b0;
    merge_valid   = 1'b0;
    merge_mshr    = '0;
    merge_beat    = 1'b0;
    merge         = '0;
    inst_rd_valid = 1'b0;
    inst_rd_mshr  = '0;
    inst_rd_beat  = 1'b0;
    rsp_ready     = 1'b0;
    fill_req_ready = 1'b0;
    fill_valid    = 1'b0;
    fill          = '0;
    flush_mark    = 1'b0;
    flush_sel     = '0;
    land_on       = 1'b0;
    foreach (freed_at[i]) freed_at[i] = -2;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    @(negedge clk_i);  // the unit's own reset leaf releases a cycle later

    // No install read was issued, so the first edge out of reset sees no install data
    fork
      begin
        @(posedge clk_i);
        if (inst_rd_data_valid) fail("install read data right after reset");
      end
    join_none

    for (cycle = 0; cycle < Watchdog; cycle++) begin
      automatic bit draining = committed >= Ops;
      automatic logic [2047:0] registered;
      automatic bit install_dirty;
      automatic bit fill_held;  // the fill register holds a beat in this cycle
      @(negedge clk_i);
      registered = outputs();

      // inputs of this cycle
      commit = '0;
      candidate = pool[$urandom_range(0, Lines - 1)];
      lookup_line = candidate;
      lookup_set  = candidate[SET_W-1:0];
      rsp_ready      = draining || $urandom_range(0, 9) < 8;
      install_ready  = draining || $urandom_range(0, 9) < 7;
      fill_req_ready = $urandom_range(0, 9) < 8;

      fill_valid = 1'b0;
      foreach (fills[i]) begin
        if (fills[i].due <= cycle) begin
          fill_valid  = 1'b1;
          fill.mshr   = MSHR_W'(fills[i].index);
          fill.beat   = fills[i].beat;
          fill.last   = entries[fills[i].index].filled != 2'b00;
          fill.resp   = fills[i].resp;
          fill.data   = fills[i].data;
          fill.poison = fills[i].poison;
          break;
        end
      end

      if (!merge_valid) merge_on = merges.size() != 0 && $urandom_range(0, 9) < merge_tenths;
      merge_valid = merge_on;
      if (merge_on) begin
        merge_mshr  = MSHR_W'(merges[0].index);
        merge_beat  = merges[0].beat;
        merge.data  = merges[0].data;
        merge.strb  = merges[0].strb;
        merge.poison = merges[0].poison;
      end
      // The data array reads an install only after the merges committed ahead of it
      if (!inst_rd_valid) begin
        inst_on = inst_reads.size() != 0 && entries[inst_reads[0].index].owed == 0 &&
                  $urandom_range(0, 9) < inst_tenths;
      end
      inst_rd_valid = inst_on;
      if (inst_on) begin
        inst_rd_mshr = MSHR_W'(inst_reads[0].index);
        inst_rd_beat = inst_reads[0].beat;
      end

      // a flush mark now and then, with a fresh selector
      flush_mark = cycle >= last_mark + int'(MarkSettle) && $urandom_range(0, 99) == 0;
      if (flush_mark) flush_sel = random_selector();

      #1;
      if (outputs() !== registered) fail("an output changed with the inputs of its cycle");
      if (cycle != 0) check_cam();
      cam_expect = cam_answer();
      check_marks();

      // A fill beat takes the line buffer port in the cycle after it arrives, and an install
      // read that arrived with a merge takes it next. Both readies are low in those cycles.
      if (merge_ready != (!fill_last && !land_on)) fail($sformatf("merge_ready %0b", merge_ready));
      if (inst_rd_ready != (!fill_last && !land_on)) begin
        fail($sformatf("inst_rd_ready %0b", inst_rd_ready));
      end
      if (merge_valid && fill_last) cov_merge_held++;
      if (inst_rd_valid && fill_last) cov_inst_held_fill++;
      if (inst_rd_valid && merge_valid && inst_rd_ready) cov_inst_held_merge++;
      if (land_on && fill_last) cov_land_held++;
      fill_held = fill_last;
      if (fill_last && fill_valid && merge_valid && inst_rd_valid) cov_port_contest++;
      fill_run = fill_valid ? fill_run + 1 : 0;
      if (fill_run == 4) cov_fill_train++;
      fill_last = fill_valid;

      // commit of this cycle: a due install first, else a request op
      if (install_due.size() != 0 && install_due[0] <= cycle) begin
        automatic entry_m entry = entries[install_index[0]];
        commit.valid   = 1'b1;
        commit.op      = OP_INSTALL;
        commit.mshr    = MSHR_W'(entry.index);
        commit.line    = entry.line;
        commit.set     = entry.set;
        commit.way     = entry.way;
        commit.outcome = (entry.error && !entry.dirty) ? OUT_INSTALL_DROP : OUT_INSTALL;
        if (entry.error && !entry.dirty) cov_error_drop++;
        if (entry.error && entry.dirty) cov_error_dirty++;
        void'(install_due.pop_front());
        void'(install_index.pop_front());
      end else if (!draining && $urandom_range(0, 9) < 6) begin
        automatic line_addr_t line = candidate;
        // Now and then an op on a no-allocate entry that is released in this cycle, as the tag
        // pipeline may commit one that it decided before it saw the release
        foreach (entries[i]) begin
          if (freed[i] && entries[i] != null && entries[i].noalloc && entries[i].open &&
              $urandom_range(
              0, 1
            ) == 0)
            line = entries[i].line;
        end
        commit = pick_op(line);
      end
      #1;
      check_install_mark(commit);
      install_dirty = install_valid && entries[install.mshr] != null && entries[install.mshr].dirty;
      take_commit(commit);

      // The allocation of this cycle is marked too. An install committing now is closed
      // already, and one taken by now is ahead of the sweep.
      if (flush_mark) begin
        last_mark = cycle;
        foreach (entries[i]) begin
          if (entries[i] != null && entries[i].open && !entries[i].noalloc &&
              !entries[i].installing && !(install_valid && install_ready && int'(install.mshr) == i) &&
              flush_selects(
              flush_sel, entries[i]
            )) begin
            entries[i].marked = 1'b1;
            cov_marked++;
          end
        end
      end

      // handshakes at the coming edge
      if (fill_valid) begin
        foreach (fills[i]) begin
          if (fills[i].due <= cycle) begin
            automatic entry_m entry = entries[fills[i].index];
            entry.filled[fills[i].beat] = 1'b1;
            entry.fill_data[fills[i].beat*256+:256] = fills[i].data;
            entry.fill_poison[fills[i].beat*4+:4] = fills[i].poison;
            if (fills[i].resp[1] && !entry.error) begin
              entry.error = 1'b1;
              entry.error_resp = fills[i].resp;
            end
            if (entry.filled == 2'b11 && entry.error) err_expect.push_back(entry);
            fills.delete(i);
            break;
          end
        end
      end

      if (merge_valid && merge_ready) begin
        automatic entry_m entry = entries[merges[0].index];
        if (entry.filled != 0) cov_merge_after_fill++;
        else cov_merge_before_fill++;
        entry.owed--;
        void'(merges.pop_front());
        merge_on = 1'b0;
      end

      // An install read is marked read when it takes the line buffer port
      if (land_on && !fill_held) begin
        landed.due = cycle + 2;
        entries[landed.index].inst_read[landed.beat] = 1'b1;
        inst_expect.push_back(landed);
        land_on = 1'b0;
      end else if (inst_rd_valid && inst_rd_ready) begin
        automatic entry_m     entry = entries[inst_reads[0].index];
        automatic inst_item_t item = inst_reads.pop_front();
        item.due    = cycle + 2;
        item.data   = entry.beat_data(item.beat);
        item.poison = entry.beat_poison(item.beat, 1'b1);
        if (merge_valid) begin
          landed  = item;
          land_on = 1'b1;
          cov_inst_landed++;
        end else begin
          entry.inst_read[item.beat] = 1'b1;
          inst_expect.push_back(item);
        end
        inst_on = 1'b0;
      end

      if (inst_rd_data_valid) begin
        if (inst_expect.size() == 0 || inst_expect[0].due != cycle) begin
          fail("install read data out of time");
        end else begin
          automatic inst_item_t item = inst_expect.pop_front();
          if (inst_rd_data.data != item.data)
            fail($sformatf("install data entry %0d beat %0d", item.index, item.beat));
          if (inst_rd_data.poison != item.poison)
            fail($sformatf("install poison %b, expected %b", inst_rd_data.poison, item.poison));
          if (inst_rd_data.strb != '1) fail("install strobes");
        end
      end
      if (inst_expect.size() != 0 && inst_expect[0].due < cycle) fail("install read data missing");

      if (rsp_valid && rsp_ready) check_response();

      if (install_valid && install_ready) begin
        automatic entry_m entry = entries[install.mshr];
        if (entry == null || entry.noalloc || entry.installing || entry.filled != 2'b11) begin
          fail("install request from an entry not ready");
        end else begin
          if (install.line != entry.line || install.set != entry.set || install.way != entry.way ||
              install.part != entry.part)
            fail("install fields");
          // A write merge committed now shows on the request from the next cycle, so the tag
          // pipeline sets dirty on an install that it takes in the cycle of such a merge.
          if (install.dirty != install_dirty) fail("install dirty");
          if (commit.valid && commit.outcome == OUT_WR_MERGE && commit.mshr == install.mshr) begin
            cov_merge_at_take++;
          end
          if (install.error != entry.error) fail("install error");
          entry.installing = 1'b1;
          // The tag pipeline commits an install five cycles after taking it at the earliest,
          // and the flush marks need two.
          install_due.push_back(cycle + $urandom_range(2, 8));
          install_index.push_back(entry.index);
        end
      end

      if (fill_req_valid && fill_req_ready) begin
        automatic entry_m entry = entries[fill_req.mshr];
        if (entry == null || entry.requested)
          fail($sformatf(
               "fill request from entry %0d not waiting (%0d)", fill_req.mshr, entry == null));
        else begin
          if (fill_req.line != entry.line) fail("fill request line");
          if (fill_req.crit_beat != entry.crit) fail("fill request critical beat");
          entry.requested = 1'b1;
          schedule_fill(entry.index);
        end
      end

      if (err_evt.valid) begin
        if (err_expect.size() == 0) fail("unexpected error event");
        else begin
          automatic entry_m entry = err_expect.pop_front();
          if (err_evt.kind != ERR_FILL || err_evt.line != entry.line || err_evt.set != entry.set ||
              err_evt.way != entry.way)
            fail("error event fields");
        end
      end

      // A merge, install or park named in the ready cycle holds the release
      for (int i = 0; i < MSHRS; i++) begin
        if (freed[i] && named_last[i])
          fail($sformatf("entry %0d released after a commit named it", i));
        if (freed[i]) begin
          check_retire(i);
          if (entries[i] == null) freed_at[i] = cycle;
        end
      end
      named_last = '0;
      if (commit.valid && commit.outcome inside {OUT_RD_MERGE, OUT_WR_MERGE, OUT_INSTALL,
                                                 OUT_INSTALL_DROP, OUT_PARK}) begin
        named_last[commit.mshr] = 1'b1;
        if (commit.outcome == OUT_PARK) cov_park++;
      end

      if (draining && busy_entries() == 0 && targets.num() == 0 && inst_expect.size() == 0) break;
    end

    // final accounting
    if (cycle >= Watchdog) fail("watchdog: entries still busy");
    if (targets.num() != 0) fail($sformatf("%0d targets never answered", targets.num()));
    if (err_expect.size() != 0) fail("missing error events");
    $display("ops %0d, cycles %0d", committed, cycle);
    $display("coverage: rd_merge %0d wr_merge %0d targets_full %0d noalloc %0d single_beat %0d",
             cov_rd_merge, cov_wr_merge, cov_targets_full, cov_noalloc, cov_single_beat);
    $display("coverage: merge_before_fill %0d merge_after_fill %0d reverse_fill %0d",
             cov_merge_before_fill, cov_merge_after_fill, cov_reverse_fill);
    $display(
      "coverage: error_drop %0d error_dirty %0d closed_realloc %0d poison_rsp %0d withdraw %0d marked %0d",
      cov_error_drop, cov_error_dirty, cov_closed_realloc, cov_poison_rsp, cov_merge_withdraw,
      cov_marked);
    $display("coverage: marked_install %0d release_merge %0d rsp_drop %0d park %0d",
             cov_marked_install, cov_release_merge, cov_rsp_drop, cov_park);
    $display(
      "coverage: fill_train %0d merge_held %0d inst_held_fill %0d inst_held_merge %0d contest %0d",
      cov_fill_train, cov_merge_held, cov_inst_held_fill, cov_inst_held_merge, cov_port_contest);
    $display(
      "coverage: alloc_after_free %0d inst_landed %0d land_held %0d merge_at_take %0d after_take %0d",
      cov_alloc_after_free, cov_inst_landed, cov_land_held, cov_merge_at_take, cov_after_take);
    if (cov_rd_merge == 0 || cov_wr_merge == 0 || cov_targets_full == 0 || cov_noalloc == 0 ||
        cov_single_beat == 0 || cov_merge_before_fill == 0 || cov_merge_after_fill == 0 ||
        cov_reverse_fill == 0 || cov_error_drop == 0 || cov_error_dirty == 0 ||
        cov_closed_realloc == 0 || cov_poison_rsp == 0 || cov_marked == 0 || cov_marked_install == 0 ||
        cov_release_merge == 0 || cov_rsp_drop == 0 || cov_park == 0 ||
        cov_alloc_after_free == 0 || cov_inst_landed == 0 || cov_after_take == 0) begin
      fail("a required case was not reached");
    end
    // Fill trains start too seldom to hold a landed install read reliably
    if (!fill_burst && cov_land_held == 0) fail("no landed install read waited for a fill beat");
    if (fill_burst && (cov_fill_train == 0 || cov_merge_held == 0 || cov_inst_held_fill == 0 ||
                       cov_inst_held_merge == 0 || cov_port_contest == 0)) begin
      fail("a required case of the fill trains was not reached");
    end
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

endmodule
