// Shared parameters, address fields and channel types of the system-level cache.
package slc_pkg;

  // VARIANTS
  typedef enum logic [0:0] {
    VARIANT_SLC8 = 1'b0,
    VARIANT_SLC2 = 1'b1
  } variant_e;

  function automatic int unsigned num_slices(variant_e variant);
    return (variant == VARIANT_SLC8) ? 8 : 2;
  endfunction

  function automatic int unsigned num_ports(variant_e variant);
    return (variant == VARIANT_SLC8) ? 4 : 2;
  endfunction

  function automatic int unsigned num_mem_ports(variant_e variant);
    return (variant == VARIANT_SLC8) ? 2 : 1;
  endfunction

  function automatic int unsigned port_data_width(variant_e variant);
    return (variant == VARIANT_SLC8) ? 256 : 128;
  endfunction

  function automatic bit decay_present(variant_e variant);
    return variant == VARIANT_SLC8;
  endfunction

  // log2 of the slice count
  function automatic int unsigned slice_bits(variant_e variant);
    return (variant == VARIANT_SLC8) ? 3 : 1;
  endfunction

  function automatic int unsigned tag_width(variant_e variant);
    return 34 - slice_bits(variant) - 10;
  endfunction

  // GEOMETRY
  localparam int unsigned PA_W = 40;
  localparam int unsigned LA_W = 34;  // line address PA[39:6]
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned BEAT_W = 256;
  localparam int unsigned BEAT_STRB_W = 32;
  localparam int unsigned BEATS = 2;  // 32 B beats per line
  localparam int unsigned BEAT_IDX_W = 1;
  localparam int unsigned WORDS_PER_BEAT = 4;  // 64-bit ECC words
  localparam int unsigned WORDS_PER_LINE = 8;
  localparam int unsigned SETS = 1024;
  localparam int unsigned SET_W = 10;
  localparam int unsigned WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned PARTS = 16;
  localparam int unsigned PART_W = 4;
  localparam int unsigned MAX_SLICES = 8;
  localparam int unsigned SLICE_W = 3;
  localparam int unsigned MAX_PORTS = 4;
  localparam int unsigned PORT_W = 2;
  localparam int unsigned MAX_MEM_PORTS = 2;
  localparam int unsigned MAX_TAG_W = 23;
  localparam int unsigned STAMP_W = 2;
  localparam int unsigned PLRU_W = 15;

  // AXI
  localparam int unsigned S_ID_W = 6;  // request ports
  localparam int unsigned M_ID_W = 8;  // memory ports
  localparam int unsigned AXUSER_W = 6;
  localparam int unsigned AXLEN_W = 8;
  localparam int unsigned AXSIZE_W = 3;
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;

  // RESOURCES
  localparam int unsigned MSHRS = 24;
  localparam int unsigned MSHR_W = 5;
  localparam int unsigned MSHR_TARGETS = 4;
  localparam int unsigned WBS = 16;
  localparam int unsigned WB_W = 4;
  localparam int unsigned REPLAYS = 16;
  localparam int unsigned REPLAY_W = 4;
  localparam int unsigned RB_SLOTS = 48;  // read return lines per port
  localparam int unsigned RB_SLOT_W = 6;
  localparam int unsigned WR_SLOTS = 32;  // write ack slots per port
  localparam int unsigned WR_SLOT_W = 5;
  localparam int unsigned WDB_SLOTS = 16;  // slice write data buffer lines
  localparam int unsigned WDB_W = 4;
  localparam int unsigned SLOT_W = WDB_W + 1;  // request field table: write data lines, then read slots
  localparam int unsigned WR_CREDITS = 4;  // write line ops per (port, slice); 4 ports x 4 = WDB_SLOTS
  localparam int unsigned RD_CREDITS = 8;  // read line ops per (port, slice)
  localparam int unsigned TBL_VER_W = 8;
  localparam int unsigned OCC_W = 18;  // lines held, whole cache
  localparam int unsigned COUNT_W = 32;

  // ECC
  localparam int unsigned TAG_DATA_W = 29;
  localparam int unsigned TAG_CHECK_W = 7;
  localparam int unsigned TAG_ENTRY_W = 36;
  localparam int unsigned DATA_CHECK_W = 8;
  localparam int unsigned DATA_WORD_W = 72;

  // EPOCHS
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned EPOCH_LOG2_W = 5;
  localparam int unsigned EPOCH_LOG2_MIN = 12;
  localparam int unsigned EPOCH_LOG2_MAX = 26;

  // ENUMS
  typedef enum logic [1:0] {
    HINT_NORMAL  = 2'd0,
    HINT_STASH   = 2'd1,
    HINT_NOALLOC = 2'd2,
    HINT_RSVD    = 2'd3   // treated as normal
  } hint_e;

  typedef enum logic [1:0] {
    RESP_OKAY   = 2'b00,
    RESP_EXOKAY = 2'b01,
    RESP_SLVERR = 2'b10,
    RESP_DECERR = 2'b11
  } axi_resp_e;

  typedef enum logic [1:0] {
    BURST_FIXED = 2'b00,
    BURST_INCR  = 2'b01,
    BURST_WRAP  = 2'b10,
    BURST_RSVD  = 2'b11
  } axi_burst_e;

  typedef enum logic [1:0] {
    FLUSH_NONE      = 2'd0,
    FLUSH_CLEAN     = 2'd1,
    FLUSH_INV       = 2'd2,
    FLUSH_CLEAN_INV = 2'd3
  } flush_op_e;

  typedef enum logic [1:0] {
    SEL_PART  = 2'd0,
    SEL_RANGE = 2'd1,
    SEL_WAY   = 2'd2,
    SEL_RSVD  = 2'd3
  } flush_sel_e;

  // Op kinds seen at the commit point
  typedef enum logic [2:0] {
    OP_READ    = 3'd0,
    OP_WRITE   = 3'd1,
    OP_INSTALL = 3'd2,
    OP_INIT    = 3'd3,
    OP_WALK    = 3'd4,
    OP_FLUSH   = 3'd5,
    OP_RCW     = 3'd6,  // correctable data error rewrite
    OP_NONE    = 3'd7
  } op_e;

  // Commit outcomes
  typedef enum logic [4:0] {
    OUT_RD_HIT          = 5'd0,
    OUT_WR_HIT          = 5'd1,
    OUT_RD_MISS         = 5'd2,   // MSHR allocated, victim evicted, tag written
    OUT_RD_MISS_NOALLOC = 5'd3,   // MSHR allocated, no victim
    OUT_WR_MISS_FULL    = 5'd4,   // full-line write or stash installed dirty
    OUT_WR_MISS_PARTIAL = 5'd5,   // fetch and merge through an MSHR
    OUT_WR_AROUND       = 5'd6,   // no-allocate write miss through a write-back entry
    OUT_RD_MERGE        = 5'd7,   // read joins an open MSHR's targets
    OUT_WR_MERGE        = 5'd8,   // write merges into an open MSHR
    OUT_RD_FORWARD      = 5'd9,   // read answered from a write-back buffer
    OUT_PARK            = 5'd10,
    OUT_EXCL_FAIL       = 5'd11,  // exclusive write without reservation, nothing written
    OUT_INSTALL         = 5'd12,  // MSHR closed, line buffer written to the data array
    OUT_INSTALL_DROP    = 5'd13,  // error fill without merged writes, way invalidated
    OUT_FLUSH_CLEAN     = 5'd14,
    OUT_FLUSH_INV       = 5'd15,
    OUT_WALK            = 5'd16,
    OUT_INIT            = 5'd17,
    OUT_RCW             = 5'd18,
    OUT_SKIP            = 5'd19   // maintenance step with nothing to do
  } outcome_e;

  // What a parked op waits for
  typedef enum logic [2:0] {
    WAIT_NONE     = 3'd0,
    WAIT_ANY_MSHR = 3'd1,  // no free MSHR or write-back entry
    WAIT_MSHR     = 3'd2,  // given MSHR frees
    WAIT_WB       = 3'd3,  // given write-back entry acked
    WAIT_LINE     = 3'd4,  // older parked op on the line commits
    WAIT_SET      = 3'd5   // an MSHR of the set closes (no way left to allocate)
  } wait_e;

  typedef enum logic [2:0] {
    ERR_NONE    = 3'd0,
    ERR_TAG_CE  = 3'd1,
    ERR_TAG_UE  = 3'd2,
    ERR_DATA_CE = 3'd3,
    ERR_DATA_UE = 3'd4,
    ERR_WB_RESP = 3'd5,  // write-back answered with an error, line lost
    ERR_FILL    = 3'd6   // fill answered with an error
  } err_kind_e;

  // ADDRESS FIELDS
  typedef logic [LA_W-1:0] line_addr_t;
  typedef logic [LA_W:0] line_count_t;  // up to every line of the address space

  // Slice index: LA[k-1:0] XOR the upper line-address bits folded in k-bit groups.
  function automatic logic [SLICE_W-1:0] slice_hash(line_addr_t line, int unsigned k);
    logic [SLICE_W-1:0] slice;
    slice = '0;
    for (int unsigned bit_index = 0; bit_index < LA_W; bit_index++) begin
      if (bit_index < k) begin
        slice[bit_index] ^= line[bit_index];
      end else if (k != 0) begin
        slice[(bit_index-k)%k] ^= line[bit_index];
      end
    end
    return slice;
  endfunction

  function automatic logic [SET_W-1:0] set_of(line_addr_t line, int unsigned k);
    return SET_W'(line >> k);
  endfunction

  function automatic logic [MAX_TAG_W-1:0] tag_of(line_addr_t line, int unsigned k);
    return MAX_TAG_W'(line >> (k + SET_W));
  endfunction

  // Rebuild a line address from slice, set and tag
  function automatic line_addr_t line_of(logic [SLICE_W-1:0] slice, logic [SET_W-1:0] set,
                                         logic [MAX_TAG_W-1:0] tag, int unsigned k);
    line_addr_t line;
    logic [SLICE_W-1:0] low;
    line = (line_addr_t'(tag) << (k + SET_W)) | (line_addr_t'(set) << k);
    low = slice ^ slice_hash(line, k);
    for (int unsigned bit_index = 0; bit_index < SLICE_W; bit_index++) begin
      if (bit_index < k) line[bit_index] = low[bit_index];
    end
    return line;
  endfunction

  // FLUSH RANGE RULE
  // A range selects the lines from base up to, but not including, base + lines. The end
  // is one bit wider than a line address, so a range may run to the top of the space.
  function automatic line_count_t range_end(line_addr_t base, line_count_t lines);
    return line_count_t'(base) + lines;
  endfunction

  // value >= bound, compared from bit 0 up with carry_i as the answer for the bits below
  // bit 0: each bit is a majority of the value bit, the inverted bound bit and the carry.
  // A compare can thus be split at any bit, its low part answered once and used as the carry
  // in of many high parts. Bits that are zero in both operands pass the carry on unchanged.
  function automatic logic not_below(line_count_t value, line_count_t bound, logic carry_i);
    logic carry;
    carry = carry_i;
    for (int unsigned bit_index = 0; bit_index <= LA_W; bit_index++) begin
      carry = (value[bit_index] && !bound[bit_index]) || (value[bit_index] && carry) ||
              (!bound[bit_index] && carry);
    end
    return carry;
  endfunction

  // base <= line < limit
  function automatic logic in_range(line_addr_t line, line_addr_t base, line_count_t limit);
    return not_below(line_count_t'(line), line_count_t'(base), 1'b1) &&
      !not_below(line_count_t'(line), limit, 1'b1);
  endfunction

  // TAG ENTRY
  // key holds {tag[20:0], stamp[1:0]} in slc8 and tag[22:0] in slc2.
  typedef struct packed {
    logic                 valid;
    logic                 dirty;
    logic [PART_W-1:0]    part;
    logic [MAX_TAG_W-1:0] key;
  } tag_entry_t;

  typedef struct packed {
    logic [TAG_CHECK_W-1:0] check;
    tag_entry_t             entry;
  } tag_word_t;

  function automatic logic [MAX_TAG_W-1:0] key_tag(logic [MAX_TAG_W-1:0] key, bit has_stamp);
    return has_stamp ? (key >> STAMP_W) : key;
  endfunction

  function automatic logic [MAX_TAG_W-1:0] make_key(logic [MAX_TAG_W-1:0] tag,
                                                    logic [STAMP_W-1:0] stamp, bit has_stamp);
    return has_stamp ? MAX_TAG_W'({tag, stamp}) : tag;
  endfunction

  // PORT -> SLICE READ REQUEST
  typedef struct packed {
    line_addr_t            line;
    logic [BEATS-1:0]      beat_mask;  // 32 B beats the op needs
    logic                  crit_beat;  // returned first
    logic [PART_W-1:0]     part;
    hint_e                 hint;
    logic                  excl;
    logic [PORT_W-1:0]     port;
    logic [S_ID_W-1:0]     id;
    logic [RB_SLOT_W-1:0]  slot;       // read return buffer line
  } rd_req_t;

  // PORT -> SLICE WRITE (one transfer per beat in beat_mask, ascending, header repeated)
  typedef struct packed {
    line_addr_t            line;
    logic [BEATS-1:0]      beat_mask;  // beats carrying at least one strobe
    logic [PART_W-1:0]     part;
    hint_e                 hint;
    logic                  excl;
    logic [PORT_W-1:0]     port;
    logic [S_ID_W-1:0]     id;
    logic [WR_SLOT_W-1:0]  slot;       // port's write ack slot
  } wr_hdr_t;

  typedef struct packed {
    wr_hdr_t                     hdr;
    logic                        beat;
    logic                        last;
    logic [BEAT_W-1:0]           data;
    logic [BEAT_STRB_W-1:0]      strb;
    logic [WORDS_PER_BEAT-1:0]   poison;
  } wr_beat_t;

  // SLICE -> PORT READ RESPONSE (one transfer per requested beat, critical beat first)
  typedef struct packed {
    logic [PORT_W-1:0]           port;
    logic [RB_SLOT_W-1:0]        slot;
    logic                        beat;
    logic                        last;   // last beat of the line op
    axi_resp_e                   resp;
    logic [BEAT_W-1:0]           data;
    logic [WORDS_PER_BEAT-1:0]   poison;
  } rd_rsp_t;

  // SLICE -> PORT WRITE ACK
  typedef struct packed {
    logic [PORT_W-1:0]     port;
    logic [WR_SLOT_W-1:0]  slot;
    axi_resp_e             resp;
  } wr_ack_t;

  // SLICE <-> MEMORY PORT
  typedef struct packed {
    line_addr_t            line;
    logic                  crit_beat;
    logic [MSHR_W-1:0]     mshr;
  } fill_req_t;

  typedef struct packed {
    logic [MSHR_W-1:0]           mshr;
    logic                        beat;
    logic                        last;
    axi_resp_e                   resp;
    logic [BEAT_W-1:0]           data;
    logic [WORDS_PER_BEAT-1:0]   poison;
  } fill_beat_t;

  // Write-back or write-around: always both beats of the line, beat 0 first
  typedef struct packed {
    line_addr_t                  line;
    logic [WB_W-1:0]             wb;
    logic                        beat;
    logic                        last;
    logic [BEAT_W-1:0]           data;
    logic [BEAT_STRB_W-1:0]      strb;
    logic [WORDS_PER_BEAT-1:0]   poison;
  } wb_beat_t;

  typedef struct packed {
    logic [WB_W-1:0]  wb;
    axi_resp_e        resp;
  } wb_ack_t;

  // PARTITION TABLES
  typedef struct packed {
    logic [WAYS-1:0]          ways;
    logic                     decay;
    logic [EPOCH_LOG2_W-1:0]  epoch_log2;
  } part_entry_t;

  typedef struct packed {
    part_entry_t [PARTS-1:0]               entry;
    logic        [PARTS-1:0][EPOCH_W-1:0]  epoch;    // global epochs
    logic        [PARTS-1:0]               armed;    // three steps since decay was last set up
    logic        [TBL_VER_W-1:0]           version;
  } part_tables_t;

  localparam part_entry_t PART_ENTRY_RESET = '{ways: '1, decay: 1'b0, epoch_log2: 5'd12};

  // EVENTS (registered at the slice, summed in slc_part)
  typedef struct packed {
    logic               install;
    logic [PART_W-1:0]  install_part;
    logic               remove;
    logic [PART_W-1:0]  remove_part;
    logic               rd_hit;
    logic [PART_W-1:0]  rd_hit_part;
    logic               rd_miss;
    logic [PART_W-1:0]  rd_miss_part;
    logic               inexact;      // tag entry lost to an uncorrectable error
  } occ_evt_t;

  typedef struct packed {
    logic               valid;
    err_kind_e          kind;
    logic [SET_W-1:0]   set;
    logic [WAY_W-1:0]   way;
    line_addr_t         line;
    logic [7:0]         syndrome;
  } err_evt_t;

  localparam int unsigned ERR_SOURCES = 4;  // error event sources of a slice
  localparam int unsigned ERR_LOST_W = $clog2(ERR_SOURCES + 1);  // events a slice drops in a cycle

  // MAINTENANCE
  typedef struct packed {
    logic               start;   // one-cycle pulse
    logic               toggle;  // flips with every accepted command
    flush_op_e          op;
    flush_sel_e         sel;
    logic [PART_W-1:0]  part;
    line_addr_t         base;
    line_count_t        lines;   // range size in lines
    logic [WAYS-1:0]    ways;
  } flush_cmd_t;

  // SLICE INTERNAL: request presented to the tag pipeline (read, or write with its data buffered)
  // Only what T1-T4 decide with rides the pipeline. The fields that only the commit record
  // and the data op read travel beside it (req_fields_t) and wait in the tag pipeline's field
  // table, in the entry named by slot, until the op commits.
  typedef struct packed {
    logic                  write;
    logic                  full_line;  // write with all 64 byte strobes set
    line_addr_t            line;
    logic [PART_W-1:0]     part;
    logic                  noalloc;    // hint no-allocate
    logic                  excl;
    logic [SLOT_W-1:0]     slot;       // write data buffer line of a write; a read's is set at issue
  } req_t;

  typedef struct packed {
    logic [BEATS-1:0]      beat_mask;
    logic                  crit_beat;
    hint_e                 hint;
    logic [PORT_W-1:0]     port;
    logic [S_ID_W-1:0]     id;
    logic [RB_SLOT_W-1:0]  rb_slot;
    logic [WR_SLOT_W-1:0]  wr_slot;
  } req_fields_t;

  // Maintenance step issued by slc_maint into the tag pipeline
  typedef struct packed {
    op_e                   op;         // OP_INIT, OP_WALK or OP_FLUSH
    logic [SET_W-1:0]      set;
    logic                  urgent;     // walker behind its schedule, goes ahead of new requests
    logic                  scrub;      // walk step also scrubs scrub_way
    logic [WAY_W-1:0]      scrub_way;
  } maint_op_t;

  // Walker settings from the registers
  typedef struct packed {
    logic                  scrub_en;
    logic [3:0]            scrub_shift;  // 0 to 10
  } walk_cfg_t;

  // SLICE INTERNAL: commit broadcast from the tag pipeline
  typedef struct packed {
    logic                  valid;
    op_e                   op;
    outcome_e              outcome;
    line_addr_t            line;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;        // hit way, allocated way or maintenance way
    logic [PART_W-1:0]     part;
    hint_e                 hint;
    logic                  excl;
    logic [BEATS-1:0]      beat_mask;
    logic                  crit_beat;
    logic [PORT_W-1:0]     port;
    logic [S_ID_W-1:0]     id;
    logic [RB_SLOT_W-1:0]  rb_slot;
    logic [WR_SLOT_W-1:0]  wr_slot;
    logic [WDB_W-1:0]      wdb_slot;   // write data, for write ops
    logic [MSHR_W-1:0]     mshr;       // allocated, matched or installing entry
    logic                  victim;     // a dirty victim goes to write-back entry wb
    line_addr_t            victim_line;
    logic [WB_W-1:0]       wb;         // victim, write-around or forwarding entry
    axi_resp_e             ack_resp;   // write ack code, EXOKAY for a successful exclusive
    logic                  again;      // flush step: the set must be visited again
    logic                  scrub;      // walk step queued a scrub of way
  } commit_t;

  // SLICE INTERNAL: first beat of an unloaded read hit, launched at T4 from the registered
  // T3 hit. The data unit takes it only when its queue and S0 are idle, and keeps the beat
  // only if the commit of the next cycle is that read hit.
  typedef struct packed {
    logic                  valid;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    logic                  beat;       // critical beat
  } data_launch_t;

  // MSHR CAM answer for the line and set looked up by the tag pipeline (the op in T2)
  typedef struct packed {
    logic                  hit;          // open entry on the line
    logic [MSHR_W-1:0]     index;
    logic                  has_reads;    // read targets present
    logic                  targets_full;
    logic                  noalloc;
    logic [WAYS-1:0]       fill_pending; // ways of the set owned by open entries
  } mshr_cam_t;

  typedef struct packed {
    logic                  hit;
    logic [WB_W-1:0]       index;
    logic                  full_line;    // whole line buffered, forwarding allowed
  } wb_cam_t;

  // Install request from the MSHR after its last fill beat
  typedef struct packed {
    logic [MSHR_W-1:0]     mshr;
    line_addr_t            line;
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    logic [PART_W-1:0]     part;
    logic                  dirty;    // writes merged
    logic                  error;    // fill answered with SLVERR or DECERR
  } install_req_t;

  // Correctable data error rewrite request from the data array
  typedef struct packed {
    logic [SET_W-1:0]      set;
    logic [WAY_W-1:0]      way;
    line_addr_t            line;
  } rcw_req_t;

  // Data moved between the data array and the line buffers
  typedef struct packed {
    logic [BEAT_W-1:0]           data;
    logic [BEAT_STRB_W-1:0]      strb;
    logic [WORDS_PER_BEAT-1:0]   poison;
  } beat_t;

endpackage
