package tb_model_pkg;
  import slc_pkg::*;
  import tb_pkg::*;
  import tb_trace_pkg::*;
  import tb_walk_pkg::*;

  // Generous bound for MSHR retirement after install or fill, which the trace does not show
  localparam int MSHR_WINDOW = 600;
  localparam int NMSHR = 24;
  localparam int NWB = 16;
  localparam int NRESV = 8;

  class set_state;
    bit valid[NWAYS];
    bit dirty[NWAYS];
    bit pending[NWAYS];
    int part[NWAYS];
    logic [1:0] stamp[NWAYS];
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
    bit decay[16];
    int epoch_log2[16];
    int arm_version[16];  // version of the commit that last restarted the generator
    longint cycle;
  endclass

  class flush_rec;
    flush_op_e op;
    flush_sel_e sel;
    int part;
    la_t base;
    longint lines;
    logic [15:0] ways;
    longint start_cycle;
    la_t selected[$];     // lines and marked fetches held at the start
  endclass

  // MODEL STATE
  localparam bit HAS_DECAY = (NSLICES == 8);
  localparam int WALK_PERIOD = 4096;
  // Reach threshold of the walker tests, the fixed lag the model once allowed from a T3
  // read to its commit. The model no longer uses it.
  localparam int T3_SLACK = 64;

  // Write-back entry release. B reaches the slice two cycles after its handshake at the
  // memory port, and the entry stays valid up to seven cycles after that.
  localparam int B_TO_SLICE = 2;
  localparam int B_TO_FREE = 7;
  localparam int CAM_TO_COMMIT = 2;  // the CAM answer moves with the op from T2 to T3
  // An entry with forwards frees once its generations close. The last R beat of a
  // forwarded read stands in for the end of the forward, which it always follows, and
  // this many cycles cover the flag clear and the free list.
  localparam int RELEASE_MARGIN = 3;

  // Commit order per slice. The tag pipeline holds one op per stage and keeps them in
  // order. The CAM answer of a commit is the lookup of its last T1 cycle, when the op two
  // records before it may still be in T3 and the one three before commits at the earliest,
  // so the answer is taken no earlier than the commit three records before it. Its table
  // read (T3 to T4) comes no earlier than the commit one record before.
  longint fire_log[NSLICES][$];
  longint rec_fire;
  longint rec_cam_low;
  longint rec_t3_low;

  // Forwards per slice in commit order, with the last R beat of their read
  class forward_rec;
    wb_rec entry;
    line_op op;
    longint commit;
    longint done = -1;
  endclass

  class read_burst;
    line_op ops[$];
  endclass

  class burst_fifo;
    read_burst q[$];
  endclass

  forward_rec forwards[NSLICES][$];
  burst_fifo read_bursts[int];  // per port and ID, read bursts in AR order
  line_op wb_waiters[NSLICES][$];  // parked misses that need a write-back entry
  bit flush_waits[NSLICES];
  longint keep_until[NSLICES];

  // Reach of the release and timing rules
  longint wb_park_after_b_longest;
  longint wb_release_longest;  // latest release the rule allowed, from the B handshake
  longint wb_reuse_after_b_shortest = -1;
  longint walk_cfg_straddle_longest;
  longint walk_cfg_straddles;

  // WALK_CFG writes in order, each applying to walk steps from two cycles after it
  class walk_cfg_rec;
    longint cycle;
    bit scrub_en;
    int scrub_shift;
  endclass

  walk_cfg_rec walk_cfg_log[$];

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
  bit shadow_decay[16];
  int shadow_log2[16];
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

  // Epoch view per slice, rebuilt from the walk records
  int e_cur[NSLICES][16];
  int e_prev[NSLICES][16];
  int walk_p[NSLICES];
  longint passes[NSLICES];
  longint pass_start[NSLICES];
  longint pass_start_log[NSLICES][$];  // commit cycles of the walk steps of set 0
  longint pass_offer[NSLICES];  // pass start: first offer of its walk step of set 0
  longint pass_finish[NSLICES];  // its 1,024th walk commit
  bit pass_was_late[NSLICES];
  bit pass_on_edge[NSLICES];  // finished within a cycle of the timer's end, either outcome is legal
  longint pass_late[NSLICES];
  longint pass_longest[NSLICES];
  longint walk_steps[NSLICES];
  longint restamps;

  // Global generators as the records show them
  int epoch_now[16];
  longint epoch_last_old[16];  // latest T3 lower bound among records showing the current epoch
  longint epoch_step_lo[16];
  longint epoch_step_hi[16];  // the step to the current epoch was visible by this cycle
  longint epoch_restart[16];
  longint epoch_steps[16];
  longint epoch_step_cycle[16][$];
  bit epoch_decay_seen[16];
  int arm_base[int];            // (arm version, partition) -> epoch at the restart
  bit arm_done[int];
  longint arm_step[int];        // epoch steps seen when the flag was first seen armed
  bit armed_now[16];
  int epoch_min_log2[16];
  int arm_serial;

  // Victim and stamp statistics for the directed tests
  longint dead_victims;
  longint dead_victims_part[16];
  longint live_victims;

  longint scrubs_queued[NSLICES];

  // Flush
  flush_rec flush_now;
  bit flush_running;
  bit flush_touched[la_t];
  wb_rec flush_wbs[$];
  longint flush_steps;
  longint flush_removed;
  longint flush_cleaned;
  longint flush_first_writeback;  // commit cycle of the running flush's first write-back

  // Errors planted through the back doors
  logic [15:0] tag_ue_plant[int];
  bit inexact_expected;
  longint rcw_records;

  // Bad data words per line, one bit per 32 B beat, and the events that hit reads of them
  // must report. A line that is written, evicted, flushed or lost is forgotten, because its
  // later events are not counted here.
  logic [1:0] data_ce_plant[la_t];
  logic [1:0] data_ue_plant[la_t];
  longint data_ce_events;
  longint data_ue_events;

  // Resource peaks per slice, for the stress tests
  int parked_now[NSLICES];
  int parked_peak[NSLICES];
  int mshr_peak[NSLICES];
  int wb_peak[NSLICES];
  int target_peak;
  longint full_list_parks;      // reads parked on an MSHR with four targets

  // Commits of ops that had parked before, in trace order, for the replay order checks
  class replay_rec;
    line_op op;
    longint cycle;
    outcome_e outcome;
  endclass

  replay_rec replay_log[$];
  bit replay_log_on;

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
      parked_now[s] = 0;
      mshr_list[s].delete();
      wb_list[s].delete();
      resv[s].delete();
      last_version[s] = 0;
      trace_cycle[s] = -1;
      init_steps[s] = 0;
      fire_log[s].delete();
      forwards[s].delete();
      wb_waiters[s].delete();
      flush_waits[s] = 0;
      keep_until[s] = -1;
    end
    read_bursts.delete();
    rlast_seen.delete();
    begin
      table_rec first = new;
      foreach (first.ways[p]) begin
        first.ways[p] = 16'hFFFF;
        first.decay[p] = 0;
        first.epoch_log2[p] = 12;
        first.arm_version[p] = -1;
      end
      first.cycle = cycle;
      tables[0] = first;
    end
    foreach (shadow_ways[p]) begin
      shadow_ways[p] = 16'hFFFF;
      shadow_decay[p] = 0;
      shadow_log2[p] = 12;
    end
    for (int sl = 0; sl < NSLICES; sl++) begin
      for (int p = 0; p < 16; p++) begin
        e_cur[sl][p] = 0;
        e_prev[sl][p] = 0;
      end
      walk_p[sl] = NSETS;
      passes[sl] = 0;
      pass_start[sl] = -1;
      pass_start_log[sl].delete();
      pass_offer[sl] = -1;
      pass_finish[sl] = -1;
      pass_was_late[sl] = 0;
      pass_on_edge[sl] = 0;
      pass_late[sl] = 0;
      pass_longest[sl] = 0;
      walk_steps[sl] = 0;
      scrubs_queued[sl] = 0;
    end
    for (int p = 0; p < 16; p++) begin
      epoch_now[p] = 0;
      epoch_last_old[p] = cycle;
      epoch_step_lo[p] = cycle;
      epoch_step_hi[p] = cycle;
      epoch_restart[p] = cycle;
      epoch_steps[p] = 0;
      epoch_step_cycle[p].delete();
      epoch_decay_seen[p] = 0;
      epoch_min_log2[p] = 12;
      armed_now[p] = 0;
    end
    arm_base.delete();
    arm_done.delete();
    arm_step.delete();
    walk_cfg_log.delete();
    flush_now = null;
    flush_running = 0;
    flush_touched.delete();
    flush_wbs.delete();
    tag_ue_plant.delete();
    data_ce_plant.delete();
    data_ue_plant.delete();
    inexact_expected = 0;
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
    if (!t.write) begin
      read_burst burst = new;
      int key;
      key = t.port * 64 + t.id;
      foreach (t.ops[i]) burst.ops.push_back(t.ops[i]);
      if (!read_bursts.exists(key)) begin
        burst_fifo fifo = new;
        read_bursts[key] = fifo;
      end
      read_bursts[key].q.push_back(burst);
    end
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
    table_rec last;
    int next_version;
    last = tables[version];
    next_version = (version + 1) % 256;
    foreach (next.ways[p]) begin
      bit decay;
      decay = HAS_DECAY && shadow_decay[p];
      next.ways[p] = ways[p];
      next.decay[p] = decay;
      next.epoch_log2[p] = shadow_log2[p];
      next.arm_version[p] = last.arm_version[p];

      // Turning decay on, or a new length while it stays on, restarts the generator
      if (decay && (!last.decay[p] || last.epoch_log2[p] != shadow_log2[p])) begin
        arm_serial++;
        next.arm_version[p] = arm_serial;
        epoch_restart[p] = cycle;
        epoch_min_log2[p] = shadow_log2[p];
        epoch_decay_seen[p] = 1;
      end
      if (!decay) next.arm_version[p] = -1;
    end
    next.cycle = cycle;
    version = next_version;
    tables[version] = next;
  endfunction

  // Shadow decay fields, kept beside the shadow masks
  function automatic void shadow_part(int part, bit decay, int epoch_log2);
    shadow_decay[part] = decay;
    shadow_log2[part] = (epoch_log2 < 12) ? 12 : ((epoch_log2 > 26) ? 26 : epoch_log2);
  endfunction

  // EPOCH VIEW AND DEAD RULE
  function automatic int epoch_view(int slice, int set, int part);
    return (set < walk_p[slice]) ? e_cur[slice][part] : e_prev[slice][part];
  endfunction

  function automatic table_rec table_at(int table_version);
    if (tables.exists(table_version)) return tables[table_version];
    return tables[version];
  endfunction

  function automatic bit line_dead(int slice, int set, set_state s, int way, int table_version,
                                   logic [15:0] armed);
    int part;
    if (!HAS_DECAY || !s.valid[way]) return 0;
    part = s.part[way];
    if (!table_at(table_version).decay[part] || !armed[part]) return 0;
    return ((epoch_view(slice, set, part) - int'(s.stamp[way])) & 3) == 3;
  endfunction

  // Dead under the current view, for tests that wait for a line to decay
  function automatic bit model_line_dead(la_t line);
    set_state s;
    int way;
    logic [15:0] armed;
    s = get_set(slice_of(line), set_of_line(line));
    way = find_way(s, line);
    if (way < 0) return 0;
    foreach (armed_now[p]) armed[p] = armed_now[p];
    return line_dead(slice_of(line), set_of_line(line), s, way, version, armed);
  endfunction

  // Lowest invalid, then lowest dead of any owner, then tree PLRU, inside the mask
  function automatic int choose_victim_decay(int slice, int set, set_state s, logic [15:0] mask,
                                             int table_version, logic [15:0] armed, output bit by_dead);
    logic [15:0] candidates;
    by_dead = 0;
    candidates = mask & ~pending_ways(s);
    if (candidates == 0) return -1;
    for (int w = 0; w < NWAYS; w++) if (candidates[w] && !s.valid[w]) return w;
    for (int w = 0; w < NWAYS; w++) begin
      if (candidates[w] && line_dead(slice, set, s, w, table_version, armed)) begin
        by_dead = 1;
        return w;
      end
    end
    return plru_pick(s.plru, candidates);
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

    // An entry is dropped once no later lookup of the slice can find it
    foreach (wb_list[slice][i]) begin
      wb_rec w = wb_list[slice][i];
      longint bound;
      bound = release_bound(w);
      if (bound >= 0 && bound + RELEASE_MARGIN < rec_cam_low) begin
        if (bound - w.b_cycle > wb_release_longest) wb_release_longest = bound - w.b_cycle;
        if (wb_open.exists(w.line) && wb_open[w.line] == w) wb_open.delete(w.line);
      end else begin
        keep_wb.push_back(w);
      end
    end
    wb_list[slice] = keep_wb;
    prune_forwards(slice);
  endfunction

  // WRITE-BACK ENTRY RELEASE
  // An entry frees seven cycles after B reaches the slice, unless forwards hold it. A
  // forward holds its entry until the generation it joined closes: the older generation
  // must drain first, and then every forward that committed before the switch. Both are
  // bounded by the ends of the forwards committed up to a cycle.
  function automatic longint release_bound(wb_rec w);
    forward_rec last;
    longint bound;
    longint drained;
    longint closed;
    if (w.b_cycle < 0) return -1;
    bound = w.b_cycle + B_TO_SLICE + B_TO_FREE;
    last = null;
    foreach (forwards[w.slice][i]) if (forwards[w.slice][i].entry == w) last = forwards[w.slice][i];
    if (last == null) return bound;
    drained = forward_end(w.slice, last.commit);
    if (drained < 0) return -1;
    closed = forward_end(w.slice, drained + RELEASE_MARGIN);
    if (closed < 0) return -1;
    return (closed + RELEASE_MARGIN > bound) ? closed + RELEASE_MARGIN : bound;
  endfunction

  // Cycle by which every forward committed up to `upto` has ended, -1 while unknown.
  // Forwards end in commit order, so the last R beat of any later one bounds them too.
  function automatic longint forward_end(int slice, longint upto);
    int last;
    longint best;
    last = -1;
    foreach (forwards[slice][i]) if (forwards[slice][i].commit <= upto) last = i;
    if (last < 0) return upto;
    best = -1;
    for (int i = last; i < forwards[slice].size(); i++) begin
      longint done;
      done = forwards[slice][i].done;
      if (done >= 0 && (best < 0 || done < best)) best = done;
    end
    return best;
  endfunction

  // Forwards that committed before every tracked entry was allocated bound nothing
  function automatic void prune_forwards(int slice);
    longint oldest;
    oldest = rec_fire;
    foreach (wb_list[slice][i]) if (wb_list[slice][i].alloc_cycle < oldest) oldest = wb_list[slice][i].alloc_cycle;
    while (forwards[slice].size() > 0 && forwards[slice][0].commit < oldest - 1) void'(forwards[slice].pop_front());
  endfunction

  // Last R beats close the read bursts of their port and ID in AR order
  function automatic void drain_rlast();
    while (rlast_seen.size() > 0) begin
      rlast_t r;
      int key;
      read_burst burst;
      r = rlast_seen.pop_front();
      key = r.port * 64 + r.id;
      if (!read_bursts.exists(key) || read_bursts[key].q.size() == 0) continue;
      burst = read_bursts[key].q.pop_front();
      foreach (burst.ops[i]) begin
        line_op op = burst.ops[i];
        if (op.outcome != int'(OUT_RD_FORWARD)) continue;
        foreach (forwards[op.slice][j]) begin
          if (forwards[op.slice][j].op == op && forwards[op.slice][j].done < 0) forwards[op.slice][j].done = r.cycle;
        end
      end
    end
  endfunction

  // The lookup of this record may have found the entry
  function automatic bit wb_may_hold(wb_rec w);
    longint bound;
    if (w == null) return 0;
    bound = release_bound(w);
    return bound < 0 || bound >= rec_cam_low;
  endfunction

  // Entries that may be off the free list at this record's T4
  function automatic int wb_maybe_busy(int slice);
    int count;
    count = 0;
    foreach (wb_list[slice][i]) begin
      longint bound;
      bound = release_bound(wb_list[slice][i]);
      if (bound < 0 || bound + RELEASE_MARGIN >= rec_fire) count++;
    end
    // A released entry may be kept for a waiting flush step or parked miss
    if (wb_waiters[slice].size() > 0 || flush_waits[slice] || rec_fire <= keep_until[slice]) count++;
    return count;
  endfunction

  function automatic void wb_waiter_done(line_op op);
    foreach (wb_waiters[op.slice][i]) begin
      if (wb_waiters[op.slice][i] == op) begin
        wb_waiters[op.slice].delete(i);
        keep_until[op.slice] = rec_fire + RELEASE_MARGIN;
        break;
      end
    end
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

  function automatic void wb_note(int slice);
    if (wb_sure(slice) > wb_peak[slice]) wb_peak[slice] = wb_sure(slice);
  endfunction

  function automatic void clear_peaks();
    for (int s = 0; s < NSLICES; s++) begin
      parked_peak[s] = parked_now[s];
      mshr_peak[s] = 0;
      wb_peak[s] = 0;
    end
    target_peak = 0;
    full_list_parks = 0;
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
      forget_data_errors(s.line[way]);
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
        wb_note(slice);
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
    if (mshr_sure(slice) > mshr_peak[slice]) mshr_peak[slice] = mshr_sure(slice);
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
      // hint, exclusive flag and partition tell the two apart where they differ.
      line_op fresh;
      line_op again;
      fresh = null;
      again = null;
      foreach (pending[key].q[i]) begin
        line_op candidate = pending[key].q[i];
        bit fits;
        fits = (candidate.hint == int'(t.hint) || (candidate.hint == 3 && t.hint == HINT_NORMAL)) &&
               candidate.excl == t.excl && candidate.part == int'(t.part);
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
    if (keep.size() != parked[op.line].q.size()) parked_now[op.slice]--;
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
    bit by_dead;
    bit needs_wb;
    outcome_e out;

    write = (t.op == OP_WRITE);
    out = t.outcome;
    op = take_op(t, write, out == OUT_PARK);
    if (op == null) return;
    if (replay_log_on && op.parked) begin
      replay_rec r = new;
      r.op = op;
      r.cycle = cycle;
      r.outcome = out;
      replay_log.push_back(r);
    end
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
    victim = choose_victim_decay(slice, set, s, mask, int'(t.tbl_version), t.armed, by_dead);
    needs_wb = (victim >= 0) && s.valid[victim] && s.dirty[victim];

    // PARK
    if (out == OUT_PARK) begin
      bit reason;
      bit is_miss;
      bit line_held;
      bit noalloc;
      noalloc = (op.hint == 2) || (mask == 0);
      line_held = wb_may_hold(w);
      reason = older_parked(op, 0) || (m != null) || line_held;
      is_miss = (hit_way < 0);
      if (line_held && !older_parked(op, 0) && m == null && w.b_cycle >= 0 &&
          rec_fire - w.b_cycle > wb_park_after_b_longest) begin
        wb_park_after_b_longest = rec_fire - w.b_cycle;
      end
      if (is_miss && m == null && !line_held) begin
        if (!noalloc && !(write && op.full) && mshr_list[slice].size() >= NMSHR) reason = 1;
        if (noalloc && !write && mshr_list[slice].size() >= NMSHR) reason = 1;
        if (!noalloc && victim < 0) reason = 1;
        if ((!noalloc && needs_wb || noalloc && write) && wb_maybe_busy(slice) >= NWB) reason = 1;
      end
      if (is_miss && (!noalloc && needs_wb || noalloc && write)) begin
        bit listed;
        listed = 0;
        foreach (wb_waiters[slice][i]) if (wb_waiters[slice][i] == op) listed = 1;
        if (!listed) wb_waiters[slice].push_back(op);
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
        parked_now[slice]++;
        if (parked_now[slice] > parked_peak[slice]) parked_peak[slice] = parked_now[slice];
      end
      if (!write && m_sure && m.targets >= 4 && !older_parked(op, 0)) full_list_parks++;
      outcome_count[out]++;
      return;
    end

    if (older_parked(op)) tb_error($sformatf("op passed an older parked op on its line (%s): %s", line_state(op), describe(t)));
    wb_waiter_done(op);

    // Every op on the line parks until its write-back entry frees
    if (w != null && w.b_cycle >= 0 && !(out inside {OUT_RD_FORWARD, OUT_EXCL_FAIL})) begin
      if (rec_fire - CAM_TO_COMMIT <= w.b_cycle + B_TO_SLICE + B_TO_FREE) begin
        tb_error($sformatf("%s committed %0d cycles after the B handshake of its line's %s, the entry holds the line until %0d: %s",
                           out.name(), rec_fire - w.b_cycle, w.around ? "write-around" : "write-back",
                           B_TO_SLICE + B_TO_FREE + CAM_TO_COMMIT + 1, describe(t)));
      end else if (wb_reuse_after_b_shortest < 0 || rec_fire - w.b_cycle < wb_reuse_after_b_shortest) begin
        wb_reuse_after_b_shortest = rec_fire - w.b_cycle;
      end
    end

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
          int owner;
          s.plru = plru_touch(s.plru, hit_way);
          if (write) s.dirty[hit_way] = 1;
          owner = s.part[hit_way];
          if (HAS_DECAY && table_at(int'(t.tbl_version)).decay[owner]) s.stamp[hit_way] = 2'(epoch_view(slice, set, owner));
          check_stamp(t, s, hit_way);
        end
        if (!write) begin
          hits[op.part]++;
          count_data_errors(op);
        end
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
          tb_error($sformatf("victim way %0d, model chooses way %0d%s (mask %04h, plru %04h, ways %s): %s",
                             t.way, victim, by_dead ? " as dead" : "", mask, s.plru,
                             describe_ways(slice, set, s, int'(t.tbl_version), t.armed), describe(t)));
        end
        if (victim >= 0 && int'(t.way) == victim && s.valid[victim]) begin
          if (by_dead) begin
            dead_victims++;
            dead_victims_part[s.part[victim]]++;
          end else begin
            live_victims++;
          end
        end
        evict(s, slice, int'(t.way), t);
        allocate(s, slice, int'(t.way), op.line, op.part, write, out != OUT_WR_MISS_FULL);
        s.stamp[t.way] = 2'(epoch_view(slice, set, op.part));
        check_stamp(t, s, int'(t.way));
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
        wb_note(slice);
      end

      OUT_RD_MERGE: begin
        if (write) tb_error($sformatf("read outcome on a write: %s", describe(t)));
        if (m == null) begin
          tb_error($sformatf("read merged into a fetch the model does not have: %s", describe(t)));
        end else begin
          m.targets++;
          m.has_reads = 1;
          if (m.targets > target_peak) target_peak = m.targets;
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
        if (w == null || w.around) begin
          tb_error($sformatf("read forwarded from a write-back the model does not have: %s", describe(t)));
        end else begin
          forward_rec forward = new;
          forward.entry = w;
          forward.op = op;
          forward.commit = rec_fire;
          forwards[slice].push_back(forward);
        end
        misses[op.part]++;
      end

      default: tb_error($sformatf("outcome not expected for a request: %s", describe(t)));
    endcase

    if (flush_running) flush_touched[op.line] = 1;

    // Data image and reservations at commit
    if (write) begin
      image[op.line] = merge_bytes(image_get(op.line), op.data, op.strb, op.poison);
      forget_data_errors(op.line);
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
      if (s.valid[m.way] && s.line[m.way] == t.line) begin
        s.pending[m.way] = 0;
        check_stamp(t, s, m.way);
      end else begin
        tb_error($sformatf("installed line is no longer in its way: %s", describe(t)));
      end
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

  // STAMPS
  function automatic string describe_ways(int slice, int set, set_state s, int table_version, logic [15:0] armed);
    string text;
    text = "";
    for (int w = 0; w < NWAYS; w++) begin
      if (!s.valid[w]) text = {text, " -"};
      else text = {text, $sformatf(" p%0d/s%0d%s%s", s.part[w], s.stamp[w], s.pending[w] ? "f" : "",
                                   line_dead(slice, set, s, w, table_version, armed) ? "d" : "")};
    end
    return text;
  endfunction

  function automatic void check_stamp(trace_t t, set_state s, int way);
    if (!HAS_DECAY) return;
    if (t.stamp != s.stamp[way]) begin
      tb_error($sformatf("stamp %0d left in way %0d, model expects %0d (owner %0d, view %0d): %s", t.stamp, way,
                         s.stamp[way], s.part[way], epoch_view(int'(t.slice), int'(t.set), s.part[way]), describe(t)));
    end
  endfunction

  // GLOBAL EPOCHS AND ARMED FLAGS
  function automatic void check_epochs(trace_t t);
    table_rec tbl;
    if (!HAS_DECAY) return;
    tbl = table_at(int'(t.tbl_version));
    for (int p = 0; p < 16; p++) begin
      int seen;
      int ahead;
      seen = int'(t.epochs[p]);
      ahead = (seen - epoch_now[p]) & 3;
      // The op read the epochs in a cycle from rec_t3_low to rec_fire - 1, so a step it
      // saw was visible by rec_fire - 1, and one it did not see came after rec_t3_low.
      if (ahead == 0) begin
        if (rec_t3_low > epoch_last_old[p]) epoch_last_old[p] = rec_t3_low;
      end else if (ahead == 1) begin
        longint low;
        longint length;
        low = (epoch_step_lo[p] > epoch_restart[p]) ? epoch_step_lo[p] : epoch_restart[p];
        length = longint'(1) << epoch_min_log2[p];
        if (rec_fire - 1 - low <= length) begin
          tb_error($sformatf("partition %0d epoch stepped to %0d at most %0d cycles after its last step or restart, epoch length %0d",
                             p, seen, rec_fire - 2 - low, length));
        end
        if (!epoch_decay_seen[p]) tb_error($sformatf("partition %0d epoch stepped to %0d with decay off", p, seen));
        epoch_now[p] = seen;
        epoch_steps[p]++;
        epoch_step_cycle[p].push_back(cycle);
        epoch_step_lo[p] = epoch_last_old[p];
        epoch_step_hi[p] = rec_fire - 1;
        epoch_last_old[p] = rec_t3_low;
        epoch_decay_seen[p] = tables[version].decay[p];
        epoch_min_log2[p] = tables[version].epoch_log2[p];
      end else if (ahead == 3) begin
        if (rec_t3_low >= epoch_step_hi[p]) begin
          tb_error($sformatf("partition %0d epoch went back to %0d in a read after cycle %0d, the step was visible by cycle %0d: %s",
                             p, seen, rec_t3_low, epoch_step_hi[p], describe(t)));
        end
      end else begin
        tb_error($sformatf("partition %0d epoch jumped from %0d to %0d: %s", p, epoch_now[p], seen, describe(t)));
        epoch_now[p] = seen;
      end

      // Armed again by the third step after the restart, cleared while decay is off
      if (!tbl.decay[p]) begin
        if (t.armed[p]) tb_error($sformatf("partition %0d armed with decay off: %s", p, describe(t)));
      end else begin
        int key;
        bit expect_armed;
        key = tbl.arm_version[p] * 16 + p;
        if (!arm_base.exists(key)) arm_base[key] = seen;
        if (((seen - arm_base[key]) & 3) == 3 && !arm_done.exists(key)) begin
          arm_done[key] = 1;
          arm_step[key] = epoch_steps[p];
        end
        expect_armed = arm_done.exists(key);
        // An op that read the epochs before the latest step, and commits after another
        // slice saw that step, may have read the flag before it was set
        if (ahead == 3 && expect_armed && arm_step[key] == epoch_steps[p]) expect_armed = 0;
        if (t.armed[p] != expect_armed) begin
          tb_error($sformatf("partition %0d armed flag %0d, expected %0d at epoch %0d (restart at epoch %0d): %s", p,
                             t.armed[p], expect_armed, seen, arm_base[key], describe(t)));
        end
      end
      if (int'(t.tbl_version) == version) armed_now[p] = t.armed[p];
    end
  endfunction

  // WALKER
  // A pass starts with the first offer of its walk step of set 0 on the
  // maintenance channel, which tb_walk_probe records. The step can wait at T0
  // behind installs and replays, and at T4 behind the data queue, for well over
  // a hundred cycles, so its commit is no measure of the pass timer. A pass is
  // late when its 1,024th walk commit is counted 2^12 or more cycles after its
  // start. The next pass starts 2^12 cycles after the start of a pass that was
  // on time, and right after the last commit of a late pass is counted. A late
  // pass pulses walk_late_o when its timer reaches 2^12. The offer, the count
  // and the pulse may each trail by a cycle, so a pass that finished within two
  // cycles of the end may go either way, and the other checks allow a cycle.
  function automatic void check_pass_start(int slice);
    longint offer;
    longint previous;
    bit late;
    longint late_at;
    offer = -1;
    for (int i = offer_cycle[slice].size() - 1; i >= 0; i--) begin
      if (offer_cycle[slice][i] < cycle) begin
        offer = offer_cycle[slice][i];
        break;
      end
    end
    if (offer < 0 || offer <= pass_offer[slice]) begin
      tb_error($sformatf("slice %0d committed the walk step of set 0 without a new offer on the maintenance channel", slice));
      return;
    end
    previous = pass_offer[slice];
    pass_offer[slice] = offer;
    if (previous < 0 || pass_finish[slice] < previous) return;
    late = 0;
    late_at = -1;
    foreach (late_cycle[slice][i]) begin
      if (late_cycle[slice][i] > previous && late_cycle[slice][i] <= offer) begin
        late = 1;
        late_at = late_cycle[slice][i];
      end
    end
    if (pass_on_edge[slice]) begin
      pass_was_late[slice] = late;
      if (late) pass_late[slice]++;
    end
    if (late != pass_was_late[slice]) begin
      tb_error($sformatf("slice %0d pass that counted its last walk commit %0d cycles after its start %s",
                         slice, pass_finish[slice] - previous, late ? "pulsed walk_late_o" : "did not pulse walk_late_o"));
    end
    if (late && (late_at - previous < WALK_PERIOD - 1 || late_at - previous > WALK_PERIOD + 1)) begin
      tb_error($sformatf("slice %0d pulsed walk_late_o %0d cycles after the pass started", slice, late_at - previous));
    end
    if (!pass_was_late[slice] && offer - previous != WALK_PERIOD) begin
      tb_error($sformatf("slice %0d started a walker pass %0d cycles after the previous one, which finished after %0d",
                         slice, offer - previous, pass_finish[slice] - previous));
    end
    if (pass_was_late[slice] && (offer - pass_finish[slice] < 1 || offer - pass_finish[slice] > 3)) begin
      tb_error($sformatf("slice %0d started a walker pass %0d cycles after the last commit of the late pass before it",
                         slice, offer - pass_finish[slice]));
    end
  endfunction

  function automatic void check_walk(trace_t t);
    int slice;
    int set;
    set_state s;
    slice = int'(t.slice);
    set = int'(t.set);
    s = get_set(slice, set);
    walk_steps[slice]++;
    outcome_count[t.outcome]++;
    if (t.outcome != OUT_WALK && t.outcome != OUT_SKIP) tb_error($sformatf("walk step with outcome %s", t.outcome.name()));

    // Pass start latches the epochs, later steps move the pointer
    if (set == 0 && walk_p[slice] == NSETS) begin
      check_pass_start(slice);
      if (HAS_DECAY) begin
        for (int p = 0; p < 16; p++) begin
          if (((int'(t.epochs[p]) - e_cur[slice][p]) & 3) > 1) begin
            tb_error($sformatf("slice %0d latched partition %0d epoch %0d over %0d, more than one step", slice, p,
                               t.epochs[p], e_cur[slice][p]));
          end
          e_prev[slice][p] = e_cur[slice][p];
          e_cur[slice][p] = int'(t.epochs[p]);
        end
      end
      walk_p[slice] = 1;
      passes[slice]++;
      pass_start[slice] = cycle;
      pass_start_log[slice].push_back(cycle);
    end else if (set == walk_p[slice] && set != 0) begin
      walk_p[slice] = set + 1;
      if (walk_p[slice] == NSETS) begin
        longint span;
        pass_finish[slice] = cycle;
        span = cycle - pass_offer[slice];
        if (span > pass_longest[slice]) pass_longest[slice] = span;
        pass_was_late[slice] = span >= WALK_PERIOD;
        pass_on_edge[slice] = span == WALK_PERIOD - 2 || span == WALK_PERIOD - 1;
        if (pass_was_late[slice]) pass_late[slice]++;
      end
    end else begin
      tb_error($sformatf("slice %0d walk step of set %0d, expected set %0d", slice, set, walk_p[slice] % NSETS));
      walk_p[slice] = set + 1;
    end

    // Lines dead under E_prev move up one so they stay dead under E_cur
    if (HAS_DECAY) begin
      for (int w = 0; w < NWAYS; w++) begin
        int part;
        if (!s.valid[w]) continue;
        part = s.part[w];
        if (e_cur[slice][part] != e_prev[slice][part] && ((e_prev[slice][part] - int'(s.stamp[w])) & 3) == 3) begin
          s.stamp[w] = s.stamp[w] + 2'd1;
          restamps++;
        end
      end
    end

    // Data scrub, with WALK_CFG as it stood when the step was offered
    if (walk_taken[slice].size() == 0 || walk_taken[slice][0].set != set) begin
      tb_error($sformatf("slice %0d committed the walk step of set %0d, the maintenance channel gave %s", slice, set,
                         (walk_taken[slice].size() == 0) ? "no step" :
                         $sformatf("set %0d", walk_taken[slice][0].set)));
    end else if (passes[slice] == 0) begin
      void'(walk_taken[slice].pop_front());
    end else begin
      walk_take_t step;
      bit at_take;
      bit at_offer;
      step = walk_taken[slice].pop_front();
      at_take = scrub_due(slice, set, s, step.take);
      at_offer = scrub_due(slice, set, s, step.first_offer);

      // A step that was on the channel when a change applied may carry either setting
      if (at_take != at_offer) begin
        longint lag;
        walk_cfg_straddles++;
        lag = rec_fire - walk_cfg_at(step.take).cycle;
        if (lag > walk_cfg_straddle_longest) walk_cfg_straddle_longest = lag;
      end
      if (t.scrub != at_take && t.scrub != at_offer) begin
        tb_error($sformatf("walk step scrub flag %0d, expected %0d for pass %0d, offered in cycle %0d and taken in cycle %0d: %s",
                           t.scrub, at_take, passes[slice] - 1, step.first_offer, step.take, describe(t)));
      end
    end
    if (t.scrub) scrubs_queued[slice]++;
  endfunction

  function automatic walk_cfg_rec walk_cfg_at(longint offer);
    walk_cfg_rec found;
    found = null;
    for (int i = walk_cfg_log.size() - 1; i >= 0 && found == null; i--) begin
      if (walk_cfg_log[i].cycle + 2 <= offer) found = walk_cfg_log[i];
    end
    if (found == null) begin
      found = new;
      found.cycle = -1;
      found.scrub_en = 0;
      found.scrub_shift = 0;
    end
    return found;
  endfunction

  // Way (n >> k) mod 16 of set s in pass n when s mod 2^k = n mod 2^k, if it holds a line
  function automatic bit scrub_due(int slice, int set, set_state s, longint offer);
    walk_cfg_rec cfg;
    longint n;
    int k;
    int way;
    cfg = walk_cfg_at(offer);
    n = passes[slice] - 1;
    k = cfg.scrub_shift;
    way = int'((n >> k) % 16);
    return cfg.scrub_en && (longint'(set) % (longint'(1) << k)) == (n % (longint'(1) << k)) && s.valid[way] &&
           !s.pending[way];
  endfunction

  // WALK_CFG reaches the walkers in the cycle after the access and slc_maint registers it
  function automatic void set_walk_cfg(bit scrub_en, int scrub_shift);
    walk_cfg_rec cfg = new;
    cfg.cycle = cycle;
    cfg.scrub_en = scrub_en;
    cfg.scrub_shift = (scrub_shift > 10) ? 10 : scrub_shift;
    walk_cfg_log.push_back(cfg);
  endfunction

  // REWRITES AND PLANTED ERRORS
  function automatic void check_rcw(trace_t t);
    set_state s;
    bit holds;
    s = get_set(int'(t.slice), int'(t.set));
    holds = s.valid[t.way] && s.line[t.way] == t.line;
    outcome_count[t.outcome]++;
    rcw_records++;
    if (t.outcome == OUT_RCW && holds) data_ce_plant.delete(t.line);
    if (t.outcome == OUT_RCW && !holds) tb_error($sformatf("rewrite of a way that no longer holds its line: %s", describe(t)));
    else if (t.outcome == OUT_SKIP && holds) tb_error($sformatf("rewrite skipped while the way holds its line: %s", describe(t)));
    else if (t.outcome != OUT_RCW && t.outcome != OUT_SKIP) tb_error($sformatf("rewrite with outcome %s", t.outcome.name()));
  endfunction

  // An uncorrectable tag entry is dropped by the next op on its set, with no removal event
  function automatic void plant_tag_ue(int slice, int set, int way);
    int key;
    key = slice * NSETS + set;
    if (!tag_ue_plant.exists(key)) tag_ue_plant[key] = '0;
    tag_ue_plant[key][way] = 1'b1;
  endfunction

  function automatic void apply_tag_ue(int slice, int set);
    int key;
    set_state s;
    key = slice * NSETS + set;
    if (!tag_ue_plant.exists(key)) return;
    s = get_set(slice, set);
    for (int w = 0; w < NWAYS; w++) begin
      if (!tag_ue_plant[key][w] || !s.valid[w]) continue;
      if (s.dirty[w]) begin
        line_val_t value;
        value = image_get(s.line[w]);
        value.undef = 1;
        image[s.line[w]] = value;
        undefined_seen = 1;
      end
      forget_data_errors(s.line[w]);
      s.valid[w] = 0;
      inexact_expected = 1;
    end
    tag_ue_plant.delete(key);
  endfunction

  // A double flip in a data word reads as poison from then on
  function automatic void plant_data_ue(la_t line, int word);
    line_val_t value;
    value = image_get(line);
    value.poison[word] = 1;
    image[line] = value;
    if (!data_ue_plant.exists(line)) data_ue_plant[line] = '0;
    data_ue_plant[line][word/4] = 1'b1;
  endfunction

  // A single flip is corrected on every read until a rewrite of the line
  function automatic void plant_data_ce(la_t line, int word);
    if (!data_ce_plant.exists(line)) data_ce_plant[line] = '0;
    data_ce_plant[line][word/4] = 1'b1;
  endfunction

  function automatic void forget_data_errors(la_t line);
    data_ce_plant.delete(line);
    data_ue_plant.delete(line);
  endfunction

  // One event per beat read that holds a bad word. Data ops run in commit order, so a read
  // committed before the rewrite of its line still finds the correctable word.
  function automatic void count_data_errors(line_op op);
    for (int beat = 0; beat < 2; beat++) begin
      if (op.need[32*beat+:32] == 0) continue;
      if (data_ue_plant.exists(op.line) && data_ue_plant[op.line][beat]) data_ue_events++;
      else if (data_ce_plant.exists(op.line) && data_ce_plant[op.line][beat]) data_ce_events++;
    end
  endfunction

  // FLUSH
  function automatic bit flush_selects(flush_rec f, la_t line, int part, int way);
    case (f.sel)
      SEL_PART: return part == f.part;
      SEL_RANGE: return f.lines != 0 && line >= f.base && longint'(line) - longint'(f.base) < f.lines;
      SEL_WAY: return f.ways[way];
      default: return 0;
    endcase
  endfunction

  function automatic logic [15:0] flush_matches(flush_rec f, set_state s);
    logic [15:0] ways;
    ways = '0;
    for (int w = 0; w < NWAYS; w++) begin
      ways[w] = s.valid[w] && !s.pending[w] && flush_selects(f, s.line[w], s.part[w], w) &&
                (f.op != FLUSH_CLEAN || s.dirty[w]);
    end
    return ways;
  endfunction

  function automatic void flush_begin(flush_op_e op, flush_sel_e sel, int part, logic [39:0] base,
                                      logic [40:0] size, logic [15:0] ways);
    flush_rec f = new;
    f.op = op;
    f.sel = sel;
    f.part = part;
    f.base = base[39:6];
    f.lines = longint'(size >> 6);
    f.ways = ways;
    f.start_cycle = cycle;
    foreach (sets[key]) begin
      set_state s = sets[key];
      for (int w = 0; w < NWAYS; w++) begin
        if (s.valid[w] && flush_selects(f, s.line[w], s.part[w], w) && (op != FLUSH_CLEAN || s.dirty[w] || s.pending[w])) begin
          f.selected.push_back(s.line[w]);
        end
      end
    end
    flush_now = f;
    flush_running = 1;
    flush_first_writeback = -1;
    flush_touched.delete();
  endfunction

  function automatic void flush_writeback(int slice, la_t line);
    wb_rec w = new;
    w.line = line;
    w.slice = slice;
    w.around = 0;
    w.value = image_get(line);
    w.strb = '1;
    w.alloc_cycle = cycle;
    if (wb_open.exists(line) && wb_open[line].b_cycle < 0) tb_error($sformatf("second write-back entry for line %09h", line));
    wb_open[line] = w;
    wb_list[slice].push_back(w);
    wb_note(slice);
    flush_wbs.push_back(w);
  endfunction

  function automatic void check_flush(trace_t t);
    int slice;
    int set;
    set_state s;
    flush_rec f;
    logic [15:0] match;
    int lowest;
    slice = int'(t.slice);
    set = int'(t.set);
    s = get_set(slice, set);
    f = flush_now;
    outcome_count[t.outcome]++;
    flush_steps++;
    if (f == null) begin
      tb_error($sformatf("flush step without a flush command: %s", describe(t)));
      return;
    end
    match = flush_matches(f, s);
    lowest = -1;
    for (int w = NWAYS - 1; w >= 0; w--) if (match[w]) lowest = w;

    case (t.outcome)
      OUT_SKIP: begin
        if (t.again) flush_waits[slice] = 1;
        if (lowest >= 0 && !(t.again && s.dirty[lowest] && f.op != FLUSH_INV)) begin
          tb_error($sformatf("flush step passed over set %0d with way %0d selected: %s", set, lowest, describe(t)));
        end
      end
      OUT_FLUSH_CLEAN, OUT_FLUSH_INV: begin
        int way;
        bit write_back;
        way = int'(t.way);
        if ((f.op == FLUSH_CLEAN) != (t.outcome == OUT_FLUSH_CLEAN)) begin
          tb_error($sformatf("flush outcome does not fit operation %s: %s", f.op.name(), describe(t)));
        end
        if (lowest < 0) begin
          tb_error($sformatf("flush step on set %0d where no line is selected: %s", set, describe(t)));
          return;
        end
        if (way != lowest) begin
          tb_error($sformatf("flush step took way %0d, lowest selected way is %0d: %s", way, lowest, describe(t)));
          way = lowest;
        end
        if (t.victim_valid && t.victim_line != s.line[way]) begin
          tb_error($sformatf("flush step names line %09h, way %0d holds %09h", t.victim_line, way, s.line[way]));
        end
        write_back = s.dirty[way] && f.op != FLUSH_INV;
        if (t.victim_dirty != write_back) begin
          tb_error($sformatf("flush step write-back flag %0d, expected %0d: %s", t.victim_dirty, write_back, describe(t)));
        end
        if (write_back) begin
          flush_writeback(slice, s.line[way]);
          if (flush_first_writeback < 0) flush_first_writeback = cycle;
        end
        if (t.outcome == OUT_FLUSH_CLEAN) begin
          s.dirty[way] = 0;
          flush_cleaned++;
        end else begin
          // INV discards dirty data, so the line reads as memory holds it
          if (s.dirty[way] && f.op == FLUSH_INV) image.delete(s.line[way]);
          forget_data_errors(s.line[way]);
          occ[s.part[way]]--;
          s.valid[way] = 0;
          flush_removed++;
        end
      end
      default: tb_error($sformatf("flush step with outcome %s", t.outcome.name()));
    endcase
    if (flush_matches(f, s) != 0 && !t.again) begin
      tb_error($sformatf("flush step left a selected line in set %0d without visiting it again: %s", set, describe(t)));
    end
  endfunction

  function automatic bit memory_holds_image(la_t line, output string why);
    line_val_t want;
    line_val_t have;
    want = image_get(line);
    have = mem_get(line);
    why = "";
    if (want.undef) return 1;
    for (int word = 0; word < 8; word++) begin
      if (want.poison[word] != have.poison[word]) begin
        why = $sformatf("word %0d poison %0d, image %0d", word, have.poison[word], want.poison[word]);
        return 0;
      end
      if (!want.poison[word] && want.data[64*word +: 64] !== have.data[64*word +: 64]) begin
        why = $sformatf("word %0d is %016h, image %016h", word, have.data[64*word +: 64], want.data[64*word +: 64]);
        return 0;
      end
    end
    return 1;
  endfunction

  // Checks once the flush reports done
  function automatic void flush_finish();
    flush_rec f;
    f = flush_now;
    flush_running = 0;
    for (int sl = 0; sl < NSLICES; sl++) begin
      if (flush_waits[sl]) keep_until[sl] = cycle + RELEASE_MARGIN;
      flush_waits[sl] = 0;
    end
    if (f == null) return;
    foreach (f.selected[i]) begin
      la_t line;
      set_state s;
      int way;
      string why;
      line = f.selected[i];
      if (flush_touched.exists(line)) continue;
      s = get_set(slice_of(line), set_of_line(line));
      way = find_way(s, line);
      if (f.op == FLUSH_CLEAN) begin
        if (way >= 0 && s.dirty[way]) tb_error($sformatf("line %09h still dirty after a CLEAN flush", line));
      end else if (way >= 0) begin
        tb_error($sformatf("line %09h still held in way %0d after a %s flush", line, way, f.op.name()));
      end
      if (f.op != FLUSH_INV && !memory_holds_image(line, why)) begin
        tb_error($sformatf("memory does not hold line %09h after the flush: %s", line, why));
      end
    end

    // Write-backs pending at the start, and those the flush made, must have their B
    for (int sl = 0; sl < NSLICES; sl++) begin
      foreach (wb_list[sl][i]) begin
        wb_rec w = wb_list[sl][i];
        if (w.b_cycle < 0 && w.alloc_cycle <= f.start_cycle) begin
          tb_error($sformatf("flush done while the %s of line %09h from before the flush waits for its B response",
                             w.around ? "write-around" : "write-back", w.line));
        end
      end
    end
    foreach (flush_wbs[i]) begin
      if (flush_wbs[i].b_cycle < 0) tb_error($sformatf("flush done while its write-back of line %09h waits for B", flush_wbs[i].line));
    end
    flush_wbs.delete();
    flush_now = null;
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

    // The record shows in the cycle after its commit
    drain_rlast();
    rec_fire = cycle - 1;
    rec_t3_low = (fire_log[index].size() > 0) ? fire_log[index][$] : 0;
    rec_cam_low = (fire_log[index].size() >= 3) ? fire_log[index][$-2] : 0;
    fire_log[index].push_back(rec_fire);
    if (fire_log[index].size() > 3) void'(fire_log[index].pop_front());

    if (t.op != OP_INIT) apply_tag_ue(index, int'(t.set));
    if (t.op inside {OP_READ, OP_WRITE, OP_WALK, OP_FLUSH}) check_epochs(t);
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
      OP_WALK: check_walk(t);
      OP_FLUSH: check_flush(t);
      OP_RCW: check_rcw(t);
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
