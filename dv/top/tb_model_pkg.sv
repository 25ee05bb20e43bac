package tb_model_pkg;
  import slc_pkg::*;
  import tb_pkg::*;

  // Generous bounds for state the trace does not show: MSHR retirement after
  // install or fill, and write-back entry release after its B response.
  localparam int MSHR_WINDOW = 600;
  localparam int WB_WINDOW = 64;
  localparam int NMSHR = 24;
  localparam int NWB = 16;
  localparam int NRESV = 8;

  class set_state;
    bit valid[NWAYS];
    bit dirty[NWAYS];
    bit pending[NWAYS];
    int part[NWAYS];
    la_t line[NWAYS];
    logic [14:0] plru;
  endclass

  class reservation;
    int port;
    int id;
    la_t line;
  endclass

  class op_fifo;
    line_op q[$];
  endclass

  class table_rec;
    logic [15:0] ways[16];
  endclass

  // MODEL STATE
  set_state sets[int];
  mshr_rec mshr_open[la_t];
  mshr_rec mshr_list[NSLICES][$];
  wb_rec wb_open[la_t];
  wb_rec wb_list[NSLICES][$];
  reservation resv[NSLICES][$];
  op_fifo pending[longint];
  op_fifo parked[la_t];
  table_rec tables[int];
  logic [15:0] shadow_ways[16];
  int version;
  int last_version[NSLICES];
  longint occ[16];
  longint hits[16];
  longint misses[16];
  longint evicted_part[16];
  longint outcome_count[32];
  longint trace_cycle[NSLICES];
  int init_steps[NSLICES];
  longint park_seq;
  longint writes_committed;
  longint reads_committed;
  bit undefined_seen;

  // PLRU
  // Heap-ordered tree, node 0 at the root and children 2n+1 (lower ways) and
  // 2n+2 (upper ways). A node bit of 1 sends the victim search to the upper half.
  function automatic logic [14:0] plru_touch(logic [14:0] bits, int way);
    int node;
    node = 0;
    for (int level = 3; level >= 0; level--) begin
      int upper;
      upper = (way >> level) & 1;
      bits[node] = (upper == 0);
      node = 2 * node + 1 + upper;
    end
    return bits;
  endfunction

  function automatic int plru_pick(logic [14:0] bits, logic [15:0] candidates);
    int node;
    int way;
    node = 0;
    way = 0;
    for (int level = 3; level >= 0; level--) begin
      int half;
      logic [15:0] lower_ways;
      logic [15:0] upper_ways;
      int upper;
      half = 1 << level;
      lower_ways = 16'(((1 << half) - 1) << way);
      upper_ways = 16'(lower_ways << half);
      upper = int'(bits[node]);
      if (upper == 1 && (candidates & upper_ways) == 0) upper = 0;
      if (upper == 0 && (candidates & lower_ways) == 0) upper = 1;
      if (upper == 1) way += half;
      node = 2 * node + 1 + upper;
    end
    return way;
  endfunction

  // STATE ACCESS
  function automatic set_state get_set(int slice, int set);
    int key;
    key = slice * NSETS + set;
    if (!sets.exists(key)) begin
      set_state fresh = new;
      fresh.plru = '0;
      sets[key] = fresh;
    end
    return sets[key];
  endfunction

  function automatic int find_way(set_state s, la_t line);
    for (int w = 0; w < NWAYS; w++) if (s.valid[w] && s.line[w] == line) return w;
    return -1;
  endfunction

  function automatic logic [15:0] pending_ways(set_state s);
    logic [15:0] ways;
    ways = '0;
    for (int w = 0; w < NWAYS; w++) ways[w] = s.valid[w] && s.pending[w];
    return ways;
  endfunction

  function automatic int choose_victim(set_state s, logic [15:0] mask);
    logic [15:0] candidates;
    candidates = mask & ~pending_ways(s);
    if (candidates == 0) return -1;
    for (int w = 0; w < NWAYS; w++) if (candidates[w] && !s.valid[w]) return w;
    return plru_pick(s.plru, candidates);
  endfunction

  function automatic longint op_key(bit write, int port, int id, la_t line);
    return (longint'(write) << 42) | (longint'(port) << 40) | (longint'(id) << 34) | longint'(line);
  endfunction

  // RESET
  function automatic void reset_model();
    sets.delete();
    mshr_open.delete();
    wb_open.delete();
    pending.delete();
    parked.delete();
    tables.delete();
    for (int s = 0; s < NSLICES; s++) begin
      mshr_list[s].delete();
      wb_list[s].delete();
      resv[s].delete();
      last_version[s] = 0;
      trace_cycle[s] = -1;
      init_steps[s] = 0;
    end
    begin
      table_rec first = new;
      foreach (first.ways[p]) first.ways[p] = 16'hFFFF;
      tables[0] = first;
    end
    foreach (shadow_ways[p]) shadow_ways[p] = 16'hFFFF;
    version = 0;
    for (int p = 0; p < 16; p++) begin
      occ[p] = 0;
      hits[p] = 0;
      misses[p] = 0;
    end
    // Cache contents are lost, so the image falls back to what memory holds.
    image.delete();
  endfunction

  function automatic bit init_complete();
    for (int s = 0; s < NSLICES; s++) if (init_steps[s] < NSETS) return 0;
    return 1;
  endfunction

  // PENDING OPS
  function automatic void expect_ops(axi_txn t);
    foreach (t.ops[i]) begin
      longint key;
      key = op_key(t.write, t.port, t.id, t.ops[i].line);
      if (!pending.exists(key)) begin
        op_fifo fifo = new;
        pending[key] = fifo;
      end
      pending[key].q.push_back(t.ops[i]);
    end
  endfunction

  function automatic void commit_table(logic [15:0] ways[16]);
    table_rec next = new;
    foreach (next.ways[p]) next.ways[p] = ways[p];
    version = (version + 1) % 256;
    tables[version] = next;
  endfunction

  // RESOURCE BOUNDS
  function automatic void prune(int slice);
    mshr_rec keep[$];
    wb_rec keep_wb[$];
    foreach (mshr_list[slice][i]) begin
      mshr_rec m = mshr_list[slice][i];
      bit gone;
      gone = (m.installed && cycle - m.install_cycle > MSHR_WINDOW) ||
             (m.noalloc && m.fill_cycle >= 0 && cycle - m.fill_cycle > MSHR_WINDOW);
      if (!gone) keep.push_back(m);
      else if (m.noalloc && mshr_open.exists(m.line) && mshr_open[m.line] == m) mshr_open.delete(m.line);
    end
    mshr_list[slice] = keep;
    foreach (wb_list[slice][i]) begin
      wb_rec w = wb_list[slice][i];
      if (w.b_cycle >= 0 && cycle - w.b_cycle > WB_WINDOW) begin
        if (wb_open.exists(w.line) && wb_open[w.line] == w) wb_open.delete(w.line);
      end else begin
        keep_wb.push_back(w);
      end
    end
    wb_list[slice] = keep_wb;
  endfunction

  function automatic bit mshr_surely_open(mshr_rec m);
    return m.noalloc ? (m.fill_cycle < 0) : !m.installed;
  endfunction

  function automatic int mshr_sure(int slice);
    int count;
    count = 0;
    foreach (mshr_list[slice][i]) if (mshr_surely_open(mshr_list[slice][i])) count++;
    return count;
  endfunction

  function automatic int wb_sure(int slice);
    int count;
    count = 0;
    foreach (wb_list[slice][i]) if (wb_list[slice][i].b_cycle < 0) count++;
    return count;
  endfunction

  // RESERVATIONS
  function automatic void resv_set(int slice, int port, int id, la_t line);
    reservation r = new;
    reservation keep[$];
    foreach (resv[slice][i]) if (!(resv[slice][i].port == port && resv[slice][i].id == id)) keep.push_back(resv[slice][i]);
    r.port = port;
    r.id = id;
    r.line = line;
    keep.push_back(r);
    // A full table gives the oldest entry to the new reservation
    if (keep.size() > NRESV) void'(keep.pop_front());
    resv[slice] = keep;
  endfunction

  function automatic void resv_clear_line(int slice, la_t line);
    reservation keep[$];
    foreach (resv[slice][i]) if (resv[slice][i].line != line) keep.push_back(resv[slice][i]);
    resv[slice] = keep;
  endfunction

  // 1 live, 0 none
  function automatic int resv_state(int slice, int port, int id, la_t line);
    foreach (resv[slice][i]) begin
      reservation r = resv[slice][i];
      if (r.port == port && r.id == id) return (r.line == line) ? 1 : 0;
    end
    return 0;
  endfunction

  // TRACE CHECKING
  function automatic string describe(trace_t t);
    return $sformatf("slice %0d %s %s line %09h set %0d way %0d part %0d hint %0d excl %0d port %0d id %0d ver %0d",
                     t.slice, t.op.name(), t.outcome.name(), t.line, t.set, t.way, t.part, t.hint,
                     t.excl, t.port, t.id, t.tbl_version);
  endfunction

  function automatic void evict(set_state s, int slice, int way, trace_t t);
    if (!t.victim_valid) begin
      if (s.valid[way]) tb_error($sformatf("victim way %0d holds line %09h but the trace shows no victim: %s",
                                           way, s.line[way], describe(t)));
      return;
    end
    if (!s.valid[way] || s.line[way] != t.victim_line || s.part[way] != int'(t.victim_part) ||
        s.dirty[way] != t.victim_dirty) begin
      tb_error($sformatf("victim mismatch, model way %0d valid %0d line %09h part %0d dirty %0d: %s",
                         way, s.valid[way], s.line[way], s.part[way], s.dirty[way], describe(t)));
    end
    if (s.valid[way]) begin
      occ[s.part[way]]--;
      evicted_part[s.part[way]]++;
      if (s.dirty[way]) begin
        wb_rec w = new;
        w.line = s.line[way];
        w.slice = slice;
        w.around = 0;
        w.value = image_get(w.line);
        w.strb = '1;
        w.alloc_cycle = cycle;
        if (wb_open.exists(w.line) && wb_open[w.line].b_cycle < 0) begin
          tb_error($sformatf("second write-back entry for line %09h", w.line));
        end
        wb_open[w.line] = w;
        wb_list[slice].push_back(w);
      end
    end
    s.valid[way] = 0;
  endfunction

  function automatic void allocate(set_state s, int slice, int way, la_t line, int part, bit dirty,
                                   bit fill_pending);
    for (int w = 0; w < NWAYS; w++) begin
      if (s.valid[w] && s.line[w] == line) tb_error($sformatf("line %09h would sit in ways %0d and %0d", line, w, way));
    end
    s.valid[way] = 1;
    s.dirty[way] = dirty;
    s.pending[way] = fill_pending;
    s.part[way] = part;
    s.line[way] = line;
    s.plru = plru_touch(s.plru, way);
    occ[part]++;
  endfunction

  function automatic mshr_rec new_mshr(int slice, la_t line, int way, bit noalloc);
    mshr_rec m = new;
    m.line = line;
    m.slice = slice;
    m.way = way;
    m.noalloc = noalloc;
    m.written = '0;
    m.alloc_cycle = cycle;
    if (mshr_sure(slice) >= NMSHR) tb_error($sformatf("slice %0d allocated more than %0d MSHRs", slice, NMSHR));
    if (mshr_open.exists(line) && mshr_surely_open(mshr_open[line])) begin
      tb_error($sformatf("line %09h in two MSHRs", line));
    end
    mshr_open[line] = m;
    mshr_list[slice].push_back(m);
    return m;
  endfunction

  // Find the line op a request commit belongs to
  function automatic line_op take_op(trace_t t, bit write, bit park);
    longint key;
    line_op op;
    key = op_key(write, int'(t.port), int'(t.id), t.line);
    if (!pending.exists(key) || pending[key].q.size() == 0) begin
      tb_error($sformatf("commit of an op that was never issued: %s", describe(t)));
      return null;
    end
    op = pending[key].q[0];
    if (park) begin
      // Parked ops of one key are a prefix of its queue. A park is the first
      // park of the first unparked op, or a re-park of a parked op, and the
      // hint and exclusive flag tell the two apart where they differ.
      line_op fresh;
      line_op again;
      fresh = null;
      again = null;
      foreach (pending[key].q[i]) begin
        line_op candidate = pending[key].q[i];
        bit fits;
        fits = (candidate.hint == int'(t.hint) || (candidate.hint == 3 && t.hint == HINT_NORMAL)) &&
               candidate.excl == t.excl;
        if (!candidate.parked) begin
          if (fits) fresh = candidate;
          break;
        end
        // Prefer the youngest parked op, which has an older one to wait for
        if (fits) again = candidate;
      end
      if (fresh != null) op = fresh;
      else if (again != null) op = again;
    end
    return op;
  endfunction

  // Parked ops and queue position of an op, for error messages
  function automatic string line_state(line_op op);
    string text;
    longint key;
    key = op_key(op.write, op.port, op.id, op.line);
    text = $sformatf("op parked %0d seq %0d, %0d queued with its key, parked on the line:", op.parked, op.park_seq,
                     pending.exists(key) ? pending[key].q.size() : 0);
    if (parked.exists(op.line)) begin
      foreach (parked[op.line].q[i]) begin
        line_op other = parked[op.line].q[i];
        text = {text, $sformatf(" port %0d id %0d seq %0d", other.port, other.id, other.park_seq)};
      end
    end
    return text;
  endfunction

  function automatic bit older_parked(line_op op, bit certain_only = 1);
    if (!parked.exists(op.line)) return 0;
    // Parks that the trace cannot attribute for certain are left out of the order check
    foreach (parked[op.line].q[i]) begin
      line_op other = parked[op.line].q[i];
      if (other == op || (certain_only && !other.park_certain)) continue;
      if (!op.parked || other.park_seq < op.park_seq) return 1;
    end
    return 0;
  endfunction

  function automatic void unpark(line_op op);
    line_op keep[$];
    if (!parked.exists(op.line)) return;
    foreach (parked[op.line].q[i]) if (parked[op.line].q[i] != op) keep.push_back(parked[op.line].q[i]);
    parked[op.line].q = keep;
  endfunction

  function automatic void finish_op(line_op op, trace_t t);
    longint key;
    key = op_key(op.write, op.port, op.id, op.line);
    foreach (pending[key].q[i]) begin
      if (pending[key].q[i] == op) begin
        if (i != 0) tb_error($sformatf("op committed ahead of an older op with the same port, ID and line: %s",
                                       describe(t)));
        pending[key].q.delete(i);
        break;
      end
    end
    if (op.parked) unpark(op);
    op.committed = 1;
    op.commit_cycle = cycle;
    op.outcome = int'(t.outcome);
  endfunction

  function automatic void check_request(trace_t t);
    bit write;
    line_op op;
    set_state s;
    int slice;
    int set;
    int hit_way;
    mshr_rec m;
    wb_rec w;
    bit m_sure;
    bit w_sure;
    logic [15:0] mask;
    int victim;
    bit needs_wb;
    outcome_e out;

    write = (t.op == OP_WRITE);
    out = t.outcome;
    op = take_op(t, write, out == OUT_PARK);
    if (op == null) return;
    slice = int'(t.slice);
    set = set_of_line(op.line);
    if (slice != op.slice) tb_error($sformatf("line %09h committed in slice %0d, hash gives %0d", op.line, slice, op.slice));
    if (int'(t.set) != set) tb_error($sformatf("trace set %0d, address gives %0d: %s", t.set, set, describe(t)));
    if (int'(t.part) != op.part) tb_error($sformatf("trace partition %0d, request has %0d", t.part, op.part));
    if (int'(t.hint) != op.hint && !(op.hint == 3 && t.hint == HINT_NORMAL)) begin
      tb_error($sformatf("trace hint %0d, request has %0d", t.hint, op.hint));
    end
    if (t.excl != op.excl) tb_error($sformatf("trace exclusive flag %0d, expected %0d: %s", t.excl, op.excl, describe(t)));
    if (!tables.exists(int'(t.tbl_version))) begin
      tb_error($sformatf("table version %0d was never committed: %s", t.tbl_version, describe(t)));
      mask = 16'hFFFF;
    end else begin
      mask = tables[int'(t.tbl_version)].ways[op.part];
    end
    if (((int'(t.tbl_version) - last_version[slice] + 256) % 256) > 128) begin
      tb_error($sformatf("table version went back from %0d: %s", last_version[slice], describe(t)));
    end
    last_version[slice] = int'(t.tbl_version);

    s = get_set(slice, set);
    prune(slice);
    hit_way = find_way(s, op.line);
    m = mshr_open.exists(op.line) ? mshr_open[op.line] : null;
    w = wb_open.exists(op.line) ? wb_open[op.line] : null;
    m_sure = (m != null) && mshr_surely_open(m);
    w_sure = (w != null) && w.b_cycle < 0;
    victim = choose_victim(s, mask);
    needs_wb = (victim >= 0) && s.valid[victim] && s.dirty[victim];

    // PARK
    if (out == OUT_PARK) begin
      bit reason;
      bit is_miss;
      reason = older_parked(op, 0) || (m != null) || (w != null);
      is_miss = (hit_way < 0);
      if (is_miss && m == null && w == null) begin
        bit noalloc;
        noalloc = (op.hint == 2) || (mask == 0);
        if (!noalloc && !(write && op.full) && mshr_list[slice].size() >= NMSHR) reason = 1;
        if (noalloc && !write && mshr_list[slice].size() >= NMSHR) reason = 1;
        if (!noalloc && victim < 0) reason = 1;
        if (!noalloc && needs_wb && wb_list[slice].size() >= NWB) reason = 1;
        if (noalloc && write && wb_list[slice].size() >= NWB) reason = 1;
      end
      if (!reason) tb_error($sformatf("park without a reason the model can see (%s): %s", line_state(op), describe(t)));
      if (!op.parked) begin
        longint key;
        key = op_key(write, int'(t.port), int'(t.id), t.line);
        op.park_certain = !pending[key].q[0].parked;
        op.parked = 1;
        op.park_seq = park_seq++;
        if (!parked.exists(op.line)) begin
          op_fifo fifo = new;
          parked[op.line] = fifo;
        end
        parked[op.line].q.push_back(op);
      end
      outcome_count[out]++;
      return;
    end

    if (older_parked(op)) tb_error($sformatf("op passed an older parked op on its line (%s): %s", line_state(op), describe(t)));

    // EXCLUSIVE WRITE
    if (write && op.excl) begin
      int state;
      state = resv_state(slice, op.port, op.id, op.line);
      if (out == OUT_EXCL_FAIL) begin
        if (state == 1) tb_error($sformatf("exclusive write failed with a live reservation: %s", describe(t)));
        op.excl_ok = 0;
        finish_op(op, t);
        outcome_count[out]++;
        return;
      end
      if (state == 0) tb_error($sformatf("exclusive write performed without a reservation: %s", describe(t)));
      op.excl_ok = 1;
    end else if (out == OUT_EXCL_FAIL) begin
      tb_error($sformatf("exclusive failure on a non-exclusive op: %s", describe(t)));
      return;
    end

    case (out)
      OUT_RD_HIT, OUT_WR_HIT: begin
        if ((out == OUT_RD_HIT) == write) tb_error($sformatf("hit outcome of the wrong kind: %s", describe(t)));
        if (hit_way < 0 || s.pending[hit_way]) begin
          tb_error($sformatf("hit on a line the model holds %s: %s",
                             (hit_way < 0) ? "nowhere" : "fill-pending", describe(t)));
        end else if (int'(t.way) != hit_way) begin
          tb_error($sformatf("hit in way %0d, model holds the line in way %0d", t.way, hit_way));
        end
        if (m_sure) tb_error($sformatf("hit while the line's fetch is open: %s", describe(t)));
        if (w_sure) tb_error($sformatf("hit while the line's write-back is pending: %s", describe(t)));
        if (hit_way >= 0) begin
          s.plru = plru_touch(s.plru, hit_way);
          if (write) s.dirty[hit_way] = 1;
        end
        if (!write) hits[op.part]++;
      end

      OUT_RD_MISS, OUT_WR_MISS_FULL, OUT_WR_MISS_PARTIAL: begin
        bit ok;
        ok = 1;
        if (out == OUT_RD_MISS && write || out != OUT_RD_MISS && !write) ok = 0;
        if (out == OUT_WR_MISS_FULL && !op.full) ok = 0;
        if (out == OUT_WR_MISS_PARTIAL && op.full) ok = 0;
        if (op.hint == 2 || mask == 0) ok = 0;
        if (!ok) tb_error($sformatf("miss outcome does not fit the request (full %0d hint %0d mask %04h): %s",
                                    op.full, op.hint, mask, describe(t)));
        if (hit_way >= 0 && !s.pending[hit_way]) tb_error($sformatf("miss on a line the model holds in way %0d: %s", hit_way, describe(t)));
        if (m_sure) tb_error($sformatf("new fetch while the line's fetch is open: %s", describe(t)));
        if (w_sure) tb_error($sformatf("miss allocated while the line's write-back is pending: %s", describe(t)));
        if (!mask[t.way]) tb_error($sformatf("fill outside the partition mask %04h: %s", mask, describe(t)));
        if (victim < 0) begin
          tb_error($sformatf("allocation although every way of mask %04h is fill-pending: %s", mask, describe(t)));
        end else if (int'(t.way) != victim) begin
          tb_error($sformatf("victim way %0d, model chooses way %0d (mask %04h, plru %04h): %s",
                             t.way, victim, mask, s.plru, describe(t)));
        end
        evict(s, slice, int'(t.way), t);
        allocate(s, slice, int'(t.way), op.line, op.part, write, out != OUT_WR_MISS_FULL);
        if (out != OUT_WR_MISS_FULL) begin
          op.mshr = new_mshr(slice, op.line, int'(t.way), 0);
          if (write) begin
            op.mshr.has_writes = 1;
            op.mshr.written = whole_words(op.strb);
          end else begin
            op.mshr.has_reads = 1;
            op.mshr.targets = 1;
          end
        end
        if (!write) misses[op.part]++;
      end

      OUT_RD_MISS_NOALLOC: begin
        if (write) tb_error($sformatf("read outcome on a write: %s", describe(t)));
        if (op.hint != 2 && mask != 0) tb_error($sformatf("no-allocate miss for hint %0d mask %04h: %s", op.hint, mask, describe(t)));
        if (hit_way >= 0 && !s.pending[hit_way]) tb_error($sformatf("miss on a line the model holds: %s", describe(t)));
        if (m_sure) tb_error($sformatf("new fetch while the line's fetch is open: %s", describe(t)));
        if (w_sure) tb_error($sformatf("fetch while the line's write-back is pending: %s", describe(t)));
        op.mshr = new_mshr(slice, op.line, -1, 1);
        op.mshr.has_reads = 1;
        op.mshr.targets = 1;
        misses[op.part]++;
      end

      OUT_WR_AROUND: begin
        wb_rec around;
        if (!write) tb_error($sformatf("write outcome on a read: %s", describe(t)));
        if (op.hint != 2 && mask != 0) tb_error($sformatf("write-around for hint %0d mask %04h: %s", op.hint, mask, describe(t)));
        if (hit_way >= 0) tb_error($sformatf("write-around of a line the model holds: %s", describe(t)));
        if (m_sure) tb_error($sformatf("write-around while the line's fetch is open: %s", describe(t)));
        if (w_sure) tb_error($sformatf("write-around while the line's write-back is pending: %s", describe(t)));
        around = new;
        around.line = op.line;
        around.slice = slice;
        around.around = 1;
        around.value.data = op.data;
        around.value.poison = op.poison;
        around.value.undef = 0;
        around.strb = op.strb;
        around.alloc_cycle = cycle;
        wb_open[op.line] = around;
        wb_list[slice].push_back(around);
      end

      OUT_RD_MERGE: begin
        if (write) tb_error($sformatf("read outcome on a write: %s", describe(t)));
        if (m == null) begin
          tb_error($sformatf("read merged into a fetch the model does not have: %s", describe(t)));
        end else begin
          m.targets++;
          m.has_reads = 1;
          if (m.targets > 4) tb_error($sformatf("more than four targets on one MSHR: %s", describe(t)));
          op.mshr = m;
        end
        misses[op.part]++;
      end

      OUT_WR_MERGE: begin
        if (!write) tb_error($sformatf("write outcome on a read: %s", describe(t)));
        if (m == null || m.noalloc) begin
          tb_error($sformatf("write merged into a fetch the model does not have: %s", describe(t)));
        end else begin
          if (m.has_reads) tb_error($sformatf("write merged into a fetch with read targets: %s", describe(t)));
          m.has_writes = 1;
          m.written |= whole_words(op.strb);
          if (m.way >= 0 && s.valid[m.way] && s.line[m.way] == op.line) s.dirty[m.way] = 1;
        end
      end

      OUT_RD_FORWARD: begin
        if (write) tb_error($sformatf("read outcome on a write: %s", describe(t)));
        if (w == null || w.around) tb_error($sformatf("read forwarded from a write-back the model does not have: %s", describe(t)));
        misses[op.part]++;
      end

      default: tb_error($sformatf("outcome not expected for a request: %s", describe(t)));
    endcase

    // Data image and reservations at commit
    if (write) begin
      image[op.line] = merge_bytes(image_get(op.line), op.data, op.strb, op.poison);
      resv_clear_line(slice, op.line);
      writes_committed++;
    end else begin
      op.snap = image_get(op.line);
      if (op.excl) resv_set(slice, op.port, op.id, op.line);
      reads_committed++;
    end
    finish_op(op, t);
    outcome_count[out]++;
  endfunction

  function automatic void check_install(trace_t t);
    mshr_rec m;
    set_state s;
    int slice;
    slice = int'(t.slice);
    if (!mshr_open.exists(t.line) || mshr_open[t.line].noalloc) begin
      tb_error($sformatf("install without an open allocating fetch: %s", describe(t)));
      return;
    end
    m = mshr_open[t.line];
    s = get_set(slice, set_of_line(t.line));
    if (m.fill_cycle < 0) tb_error($sformatf("install before the last fill beat: %s", describe(t)));
    if (int'(t.way) != m.way) tb_error($sformatf("install into way %0d, the miss allocated way %0d", t.way, m.way));
    if (m.err != 0 && !m.has_writes) begin
      if (t.outcome != OUT_INSTALL_DROP) tb_error($sformatf("failed fill without writes was installed: %s", describe(t)));
      if (s.valid[m.way] && s.line[m.way] == t.line) begin
        s.valid[m.way] = 0;
        occ[s.part[m.way]]--;
      end
    end else begin
      if (t.outcome != OUT_INSTALL) tb_error($sformatf("fill not installed: %s", describe(t)));
      if (s.valid[m.way] && s.line[m.way] == t.line) s.pending[m.way] = 0;
      else tb_error($sformatf("installed line is no longer in its way: %s", describe(t)));
      if (m.err != 0) begin
        line_val_t value;
        value = image_get(t.line);
        for (int word = 0; word < 8; word++) if (m.written[8*word +: 8] != 8'hFF) value.poison[word] = 1;
        image[t.line] = value;
      end
    end
    m.installed = 1;
    m.install_cycle = cycle;
    mshr_open.delete(t.line);
    outcome_count[t.outcome]++;
  endfunction

  bit trace_print = $test$plusargs("trace_print");

  function automatic void print_outcomes();
    string text;
    text = "";
    for (int i = 0; i <= int'(OUT_SKIP); i++) begin
      outcome_e out;
      out = outcome_e'(i);
      if (outcome_count[i] != 0) text = {text, $sformatf(" %s %0d", out.name(), outcome_count[i])};
    end
    tb_note($sformatf("outcomes:%s", text));
  endfunction

  function automatic void on_trace(trace_t t, int index);
    if (trace_print && t.op != OP_INIT) tb_note(describe(t));
    if (int'(t.slice) != index) tb_error($sformatf("trace of slice %0d carries slice %0d", index, t.slice));
    if (trace_cycle[index] >= 0 && longint'(t.cycle) <= trace_cycle[index]) begin
      tb_error($sformatf("trace cycle stamp %0d not after %0d in slice %0d", t.cycle, trace_cycle[index], index));
    end
    trace_cycle[index] = longint'(t.cycle);
    case (t.op)
      OP_INIT: begin
        if (t.outcome != OUT_INIT) tb_error($sformatf("initialization step with outcome %s", t.outcome.name()));
        init_steps[index]++;
      end
      OP_READ, OP_WRITE: begin
        if (init_steps[index] < NSETS) tb_error($sformatf("request committed before slice %0d finished initialization", index));
        check_request(t);
      end
      OP_INSTALL: check_install(t);
      OP_WALK, OP_RCW: outcome_count[t.outcome]++;
      default: tb_error($sformatf("unexpected trace record: %s", describe(t)));
    endcase
  endfunction

  // End-of-test state checks
  function automatic void check_drained();
    foreach (pending[key]) begin
      if (pending[key].q.size() != 0) begin
        line_op op = pending[key].q[0];
        tb_error($sformatf("%0d ops never committed, first %s port %0d id %0d line %09h", pending[key].q.size(),
                           op.write ? "write" : "read", op.port, op.id, op.line));
      end
    end
    foreach (mshr_open[line]) begin
      if (!mshr_open[line].noalloc) tb_error($sformatf("fetch of line %09h never installed", line));
    end
  endfunction

  function automatic longint model_occupancy(int part);
    return occ[part];
  endfunction

endpackage
