package tb_pkg;
  import slc_pkg::*;

  // VARIANT
`ifdef SLC_VARIANT_SLC2
  localparam variant_e VARIANT = VARIANT_SLC2;
  localparam string VARIANT_NAME = "slc2";
`else
  localparam variant_e VARIANT = VARIANT_SLC8;
  localparam string VARIANT_NAME = "slc8";
`endif
  localparam int NPORTS = num_ports(VARIANT);
  localparam int NSLICES = num_slices(VARIANT);
  localparam int NMEM = num_mem_ports(VARIANT);
  localparam int DATA_W = port_data_width(VARIANT);
  localparam int BUS_BYTES = DATA_W / 8;
  localparam int LANES = DATA_W / 64;
  localparam int BUS_SIZE = (DATA_W == 256) ? 5 : 4;
  localparam int KBITS = (NSLICES == 8) ? 3 : 1;
  localparam int MEM_BEATS = 64 / BUS_BYTES;
  localparam int NSETS = 1024;
  localparam int NWAYS = 16;

  typedef logic [33:0] la_t;
  typedef logic [DATA_W-1:0] bus_t;
  typedef logic [BUS_BYTES-1:0] strb_t;
  typedef logic [LANES-1:0] lanes_t;

  // RUN STATE
  longint cycle;
  int unsigned seed = 1;
  int errors;
  int max_errors = 20;
  bit in_reset = 1;
  string test_name = "";

  function automatic void tb_error(string msg);
    errors++;
    $display("ERROR %0d @%0d: %s", errors, cycle, msg);
    if (errors >= max_errors) begin
      $display("RESULT: FAIL %s (%0d errors, stopped)", test_name, errors);
      $finish;
    end
  endfunction

  function automatic void tb_note(string msg);
    $display("[%0d] %s", cycle, msg);
  endfunction

  function automatic int urange(int lo, int hi);
    return (hi <= lo) ? lo : lo + int'($urandom % (hi - lo + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

  // ADDRESS MAP
  // Slice hash, written from the address map rules rather than taken from the RTL package.
  function automatic int slice_of(la_t line);
    int slice;
    slice = int'(line) & ((1 << KBITS) - 1);
    for (int j = 0; j < 34 - KBITS; j++) begin
      if (line[KBITS+j]) slice ^= 1 << (j % KBITS);
    end
    return slice;
  endfunction

  function automatic int set_of_line(la_t line);
    return int'((line >> KBITS) & 34'd1023);
  endfunction

  function automatic longint tag_of_line(la_t line);
    return longint'(line >> (KBITS + 10));
  endfunction

  function automatic la_t make_line(int slice, int set, longint tag);
    la_t line;
    line = (la_t'(tag) << (KBITS + 10)) | (la_t'(set) << KBITS);
    return line | la_t'(slice ^ slice_of(line));
  endfunction

  function automatic int mem_port_of(la_t line);
    return (NMEM == 2) ? slice_of(line) / 4 : 0;
  endfunction

  // LINE VALUES
  typedef struct packed {
    logic [511:0] data;
    logic [7:0]   poison;
    logic         undef;
  } line_val_t;

  function automatic logic [63:0] mix64(logic [63:0] value);
    logic [63:0] z;
    z = value + 64'h9E3779B97F4A7C15;
    z = (z ^ (z >> 30)) * 64'hBF58476D1CE4E5B9;
    z = (z ^ (z >> 27)) * 64'h94D049BB133111EB;
    return z ^ (z >> 31);
  endfunction

  function automatic line_val_t initial_line(la_t line);
    line_val_t value;
    value.poison = '0;
    value.undef = 1'b0;
    for (int w = 0; w < 8; w++) value.data[64*w+:64] = mix64({line, w[2:0], 27'(seed)});
    return value;
  endfunction

  // Memory contents as the memory model holds them, and the architectural image
  // that every read is checked against. An absent image entry equals memory.
  line_val_t mem_store[la_t];
  line_val_t image[la_t];

  function automatic line_val_t mem_get(la_t line);
    if (mem_store.exists(line)) return mem_store[line];
    return initial_line(line);
  endfunction

  function automatic line_val_t image_get(la_t line);
    if (image.exists(line)) return image[line];
    return mem_get(line);
  endfunction

  // A word loses its poison only when this one op writes all eight bytes.
  function automatic line_val_t merge_bytes(line_val_t value, logic [511:0] data, logic [63:0] strb,
                                            logic [7:0] poison);
    for (int w = 0; w < 8; w++) begin
      logic [7:0] bytes;
      bytes = strb[8*w+:8];
      if (bytes == 0) continue;
      for (int b = 0; b < 8; b++) if (bytes[b]) value.data[64*w+8*b+:8] = data[64*w+8*b+:8];
      if (poison[w]) value.poison[w] = 1'b1;
      else if (bytes == 8'hFF) value.poison[w] = 1'b0;
    end
    if (&strb) value.undef = 1'b0;
    return value;
  endfunction

  // TRANSACTIONS
  typedef class line_op;
  typedef class mshr_rec;

  class axi_txn;
    bit write;
    int port;
    int id;
    logic [39:0] addr;
    int len;
    int size;
    int burst = 1;
    bit lock;
    logic [5:0] user;
    bus_t wdata[$];
    strb_t wstrb[$];
    lanes_t wuser[$];
    bus_t rdata[$];
    int rresp[$];
    lanes_t ruser[$];
    int bresp = -1;
    bit done;
    bit aborted;
    bit excl;             // treated as exclusive by the block
    bit check_data = 1;
    longint t_submit = -1;
    longint t_addr = -1;
    longint t_first = -1;
    longint t_done = -1;
    line_op ops[$];

    function int part();
      return int'(user[3:0]);
    endfunction

    function int hint();
      return int'(user[5:4]);
    endfunction

    function int beats();
      return len + 1;
    endfunction
  endclass

  class line_op;
    axi_txn txn;
    bit write;
    int port;
    int id;
    la_t line;
    int slice;
    int part;
    int hint;
    bit excl;
    logic [511:0] data;
    logic [63:0] strb;
    logic [7:0] poison;
    logic [63:0] need;
    int crit;             // 32 B beat of the first transfer
    bit full;
    bit committed;
    bit parked;
    bit park_certain;     // no other op of its key was parked when it parked
    longint park_seq;
    longint commit_cycle = -1;
    int outcome = -1;
    bit excl_ok;
    line_val_t snap;
    mshr_rec mshr;
  endclass

  // Records shared by the reference model and the memory model
  class mshr_rec;
    la_t line;
    int slice;
    int way;
    bit noalloc;
    int targets;
    bit has_reads;
    bit has_writes;
    logic [63:0] written;         // words written whole by one op
    int err;
    bit fetched;
    longint alloc_cycle = -1;
    longint fill_cycle = -1;
    longint install_cycle = -1;
    bit installed;
  endclass

  class wb_rec;
    la_t line;
    int slice;
    bit around;
    line_val_t value;
    logic [63:0] strb;
    bit sent;
    longint alloc_cycle = -1;
    longint b_cycle = -1;
    int resp;
  endclass

  // Address and byte lanes of one beat, as AXI4 defines them
  function automatic void beat_span(axi_txn t, int beat, output logic [39:0] addr, output int lo,
                                    output int hi);
    longint nbytes;
    longint total;
    logic [39:0] aligned;
    logic [39:0] lower;
    nbytes = longint'(1) << t.size;
    aligned = t.addr & ~(40'(nbytes) - 1);
    case (t.burst)
      0: addr = t.addr;
      2: begin
        total = nbytes * t.beats();
        lower = t.addr & ~(40'(total) - 1);
        addr = aligned + 40'(beat * nbytes);
        if (addr >= lower + 40'(total)) addr -= 40'(total);
      end
      default: addr = (beat == 0) ? t.addr : aligned + 40'(beat * nbytes);
    endcase
    lo = int'(addr % BUS_BYTES);
    hi = int'((addr & ~(40'(nbytes) - 1)) % BUS_BYTES) + int'(nbytes) - 1;
  endfunction

  function automatic bit excl_legal(axi_txn t);
    longint total;
    total = longint'(t.beats()) << t.size;
    if (!t.lock || t.burst == 0 || t.beats() > 16 || total > 64) return 0;
    if ((total & (total - 1)) != 0) return 0;
    if ((t.addr % total) != 0) return 0;
    return 1;
  endfunction

  // Split a burst into its line ops: one per line for INCR and WRAP, in the
  // order the lines are touched, and one per beat for FIXED.
  function automatic void build_ops(axi_txn t);
    line_op by_line[la_t];
    logic [39:0] last_addr;
    longint container;
    container = longint'(t.beats()) << t.size;
    t.ops.delete();
    t.excl = excl_legal(t);
    for (int beat = 0; beat < t.beats(); beat++) begin
      logic [39:0] addr;
      int lo;
      int hi;
      la_t line;
      line_op op;
      beat_span(t, beat, addr, lo, hi);
      line = addr[39:6];

      // A WRAP write, and a WRAP read whose container is larger than a line,
      // starts new ops where it wraps back to the container base. The line of
      // the first beat then gets a second op for the bytes after the wrap.
      if (t.burst == 2 && beat > 0 && addr < last_addr && (t.write || container > 64))
        by_line.delete();
      last_addr = addr;

      if (t.burst != 0 && by_line.exists(line)) begin
        op = by_line[line];
      end else begin
        op = new;
        op.txn = t;
        op.write = t.write;
        op.port = t.port;
        op.id = t.id;
        op.line = line;
        op.slice = slice_of(line);
        op.part = t.part();
        op.hint = t.hint();
        op.excl = t.excl;
        op.data = '0;
        op.strb = '0;
        op.poison = '0;
        op.need = '0;
        op.crit = int'(addr % 64) / 32;
        t.ops.push_back(op);
        by_line[line] = op;
      end
      for (int lane = lo; lane <= hi; lane++) begin
        int offset;
        offset = int'((addr & ~40'(BUS_BYTES - 1)) % 64) + lane;
        if (t.write) begin
          if (t.wstrb[beat][lane]) begin
            op.strb[offset] = 1'b1;
            op.data[8*offset +: 8] = t.wdata[beat][8*lane +: 8];
            if (t.wuser[beat][lane/8]) op.poison[offset/8] = 1'b1;
          end
        end else begin
          op.need[offset] = 1'b1;
        end
      end
    end
    foreach (t.ops[i]) t.ops[i].full = &t.ops[i].strb;
  endfunction

  // Byte mask of the words that one op writes completely
  function automatic logic [63:0] whole_words(logic [63:0] strb);
    logic [63:0] mask;
    mask = '0;
    for (int w = 0; w < 8; w++) if (&strb[8*w+:8]) mask[8*w+:8] = 8'hFF;
    return mask;
  endfunction

  // SUBMISSION QUEUES
  axi_txn ar_queue[NPORTS][$];
  axi_txn aw_queue[NPORTS][$];

  // Backpressure and pacing knobs, in percent
  int req_valid_gap = 0;
  int req_ready_gap = 0;
  int mem_ready_gap = 0;
  int mem_valid_gap = 0;
  int mem_lat_min = 20;
  int mem_lat_max = 40;
  int mem_b_lat_min = -1;  // write response latency, -1 takes the read latency
  int mem_b_lat_max = -1;
  int mem_rd_err_pct = 0;
  int mem_wr_err_pct = 0;
  bit mem_reorder = 1;
  bit mem_hold_r;  // fills wait until released
  bit mem_hold_b;  // write responses wait until released
  bit mem_newest_first;  // release held responses youngest first
  int forced_rd_err[la_t];  // one-shot fill error per line
  int forced_wr_err[la_t];  // one-shot write-back error per line

  // Long stalls: each cycle a run of up to *_hold_max cycles starts with *_hold_pct percent
  int ready_hold_pct = 0;  // RREADY and BREADY, each port on its own
  int ready_hold_max = 1;
  int w_hold_pct = 0;  // WVALID
  int w_hold_max = 1;

  // A stall run that is going on, or one that starts now
  function automatic bit hold_run(inout int left, input int percent, input int longest);
    if (left > 0) begin
      left--;
      return 1;
    end
    if (percent > 0 && chance(percent)) begin
      left = urange(0, longest - 1);
      return 1;
    end
    return 0;
  endfunction

  int open_txns;
  int mem_rd_busy[la_t];
  int mem_wr_busy[la_t];
  int mem_jobs;
  longint mem_fills_started;
  longint last_progress;

  function automatic void txn_done(axi_txn t, bit aborted);
    if (t.done) return;
    t.done = 1;
    t.aborted = aborted;
    t.t_done = cycle;
    open_txns--;
    last_progress = cycle;
  endfunction

  // Poison one word of a line in memory before any request touches it
  function automatic void poison_memory(la_t line, int word);
    line_val_t value;
    value = mem_get(line);
    value.poison[word] = 1;
    mem_store[line] = value;
  endfunction

  // Shorten an INCR burst that would cross a 4 KB boundary
  function automatic void clip_4k(axi_txn t);
    longint nbytes;
    longint start;
    nbytes = longint'(1) << t.size;
    start = longint'(t.addr & 40'hFFF) & ~(nbytes - 1);
    if (t.burst == 1) while (t.len > 0 && start + longint'(t.len + 1) * nbytes > 4096) t.len--;
  endfunction

  function automatic void submit(axi_txn t);
    clip_4k(t);
    if (t.write)
      while (t.wdata.size() > t.beats()) begin
        void'(t.wdata.pop_back());
        void'(t.wstrb.pop_back());
        void'(t.wuser.pop_back());
      end
    build_ops(t);
    open_txns++;
    t.t_submit = cycle;
    if (t.write) aw_queue[t.port].push_back(t);
    else ar_queue[t.port].push_back(t);
  endfunction

  function automatic axi_txn make_read(int port, int id, logic [39:0] addr, int len, int size,
                                       int burst, int part, int hint, bit lock = 0);
    axi_txn t = new;
    t.write = 0;
    t.port = port;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.lock = lock;
    t.user = {hint[1:0], part[3:0]};
    return t;
  endfunction

  // Write with random data; strobes cover the active lanes unless sparse is set
  function automatic axi_txn make_write(int port, int id, logic [39:0] addr, int len, int size,
                                        int burst, int part, int hint, bit lock = 0, bit sparse = 0,
                                        int poison_pct = 0);
    axi_txn t = new;
    t.write = 1;
    t.port = port;
    t.id = id;
    t.addr = addr;
    t.len = len;
    t.size = size;
    t.burst = burst;
    t.lock = lock;
    t.user = {hint[1:0], part[3:0]};
    for (int beat = 0; beat < t.beats(); beat++) begin
      logic [39:0] beat_addr;
      int lo;
      int hi;
      bus_t data;
      strb_t strb;
      lanes_t poison;
      beat_span(t, beat, beat_addr, lo, hi);
      for (int i = 0; i < DATA_W / 32; i++) data[32*i+:32] = $urandom;
      strb = '0;
      for (int lane = lo; lane <= hi; lane++) strb[lane] = sparse ? chance(70) : 1'b1;
      poison = '0;
      for (int lane = 0; lane < LANES; lane++)
      if (poison_pct > 0 && chance(poison_pct)) poison[lane] = 1'b1;
      t.wdata.push_back(data);
      t.wstrb.push_back(strb);
      t.wuser.push_back(poison);
    end
    return t;
  endfunction

  // Burst covering one whole line with the widest beats
  function automatic axi_txn line_read(int port, int id, la_t line, int part, int hint = 0);
    return make_read(port, id, {line, 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, part, hint);
  endfunction

  function automatic axi_txn line_write(int port, int id, la_t line, int part, int hint = 0);
    return make_write(port, id, {line, 6'd0}, MEM_BEATS - 1, BUS_SIZE, 1, part, hint);
  endfunction

  // PERFORMANCE COUNTERS
  longint req_r_beats[NPORTS];
  longint req_r_bytes;
  longint mem_r_beats[NMEM];
  longint mem_w_beats[NMEM];
  int mem_rd_inflight[NMEM];
  int mem_rd_inflight_max;  // per memory port
  int mem_rd_inflight_total_max;  // over every memory port
  longint mem_reads;
  int mem_line_reads[la_t];

  function automatic int mem_reads_of(la_t line);
    return mem_line_reads.exists(line) ? mem_line_reads[line] : 0;
  endfunction

  // FIGURES
  // One line per measured figure, e.g. "FIGURE read_hit_latency_32b 14 cycles target <= 16".
  function automatic void figure(string name, string value, string unit, string target);
    $display("FIGURE %s %s %s target %s", name, value, unit, target);
  endfunction

endpackage
