// Replay queue of parked line ops, woken by the event each one waits for and issued oldest first.
module slc_replay
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
#(
  parameter int unsigned SLICE_BITS = 3,
  parameter int unsigned ENTRIES = REPLAYS,
  localparam int unsigned EntryW = $clog2(ENTRIES)
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // Park and release at commit
  input  logic                               park_valid_i,
  input  logic                               park_new_i,     // first park, takes a free entry
  input  logic [EntryW-1:0]                  park_entry_i,   // entry of a replayed op
  input  req_t                               park_req_i,
  input  wait_e                              park_wait_i,
  input  logic [WAIT_INDEX_W-1:0]            park_index_i,
  input  logic                               park_woken_i,
  input  logic                               park_wb_i,      // found no write-back entry
  input  logic                               release_valid_i,
  input  logic [EntryW-1:0]                  release_entry_i,

  // Issue at T0, the rest of the request follows a cycle later
  output logic                               issue_valid_o,
  output logic [EntryW-1:0]                  issue_entry_o,
  output line_addr_t                         issue_line_o,
  output logic [SET_W-1:0]                   issue_set_o,
  input  logic                               issue_ready_i,
  output replay_payload_t                    payload_o,

  // Line CAM at T2: parked ops older than the looked-up op
  // verilator lint_off UNUSEDSIGNAL
  input  line_addr_t                         cam_line_i,     // the bits below the slice hash are not compared
  // verilator lint_on UNUSEDSIGNAL
  input  logic                               cam_replay_i,
  input  logic [EntryW-1:0]                  cam_entry_i,
  output logic [ENTRIES-1:0]                 cam_match_o,
  output logic [ENTRIES-1:0][ENTRIES-1:0]    older_o,

  // Wake events, registered here before use
  input  logic [MSHRS-1:0]                   mshr_freed_i,
  input  logic [WBS-1:0]                     wb_freed_i,
  input  logic [WBS-1:0]                     wb_spare_i,      // releases not kept for an owner
  input  logic                               keep_wake_i,     // an entry is kept for this op
  input  logic [EntryW-1:0]                  keep_wake_entry_i,

  // Oldest parked miss that waits for a write-back entry
  output logic                               keep_valid_o,
  output logic [EntryW-1:0]                  keep_entry_o,

  output logic [EntryW:0]                    count_o
);

  `include "slc_assert.svh"

  localparam int unsigned Pairs = ENTRIES * (ENTRIES - 1) / 2;

  typedef struct packed {
    wait_e                   kind;
    logic [WAIT_INDEX_W-1:0] index;
  } wait_t;

  // Bit of the pair (low, high) in the age triangle, low < high
  function automatic int unsigned pair_bit(int unsigned low, int unsigned high);
    return low * (2 * ENTRIES - low - 1) / 2 + (high - low - 1);
  endfunction

  // A parked miss wakes only on a release that no owner keeps. A kept release wakes its owner
  // through keep_wake_i instead.
  function automatic logic wait_met(wait_t waiting, logic [MSHRS-1:0] freed_mshrs,
                                    logic [WBS-1:0] freed_wbs, logic [WBS-1:0] spare_wbs);
    case (waiting.kind)
      WAIT_ANY_MSHR: return (|freed_mshrs) || (|spare_wbs);
      WAIT_SET:      return |freed_mshrs;
      WAIT_MSHR:     return freed_mshrs[MSHR_W'(waiting.index)];
      WAIT_WB:       return freed_wbs[WB_W'(waiting.index)];
      WAIT_LINE:     return 1'b0;
      default:       return 1'b1;
    endcase
  endfunction

  // A miss that found no MSHR, write-back entry or way to allocate
  function automatic logic parked_miss(wait_e kind);
    return (kind == WAIT_ANY_MSHR) || (kind == WAIT_SET);
  endfunction

  function automatic logic [EntryW-1:0] encode(logic [ENTRIES-1:0] onehot);
    logic [EntryW-1:0] index;
    index = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      if (onehot[entry]) index |= EntryW'(entry);
    end
    return index;
  endfunction

  logic [ENTRIES-1:0]              valid_q;
  logic [ENTRIES-1:0]              busy_q;          // replaying, between issue and commit
  logic [ENTRIES-1:0]              woken_q;
  logic [ENTRIES-1:0]              wb_need_q;       // parked miss found no write-back entry
  wait_t [ENTRIES-1:0]             wait_q;
  line_addr_t [ENTRIES-1:0]        line_q;
  logic [Pairs-1:0]                first_q;         // low entry of the pair parked first
  logic [EntryW:0]                 count_q;
  logic [ENTRIES-1:0]              offer_q;         // entry chosen for T0, one-hot
  logic                            issued_q;        // the last cycle issued, no offer now
  logic [ENTRIES-1:0]              offer;
  logic [MSHRS-1:0]                mshr_freed_q;
  logic [WBS-1:0]                  wb_freed_q;
  logic [WBS-1:0]                  wb_spare_q;
  logic                            late_release_q;  // commit of the last cycle
  logic                            late_woken_q;
  logic                            late_replay_q;
  logic [EntryW-1:0]               late_entry_q;

  logic [ENTRIES-1:0][ENTRIES-1:0] older;           // [i][j]: i parked before j
  logic [ENTRIES-1:0]              miss;
  logic [ENTRIES-1:0]              live;
  logic [ENTRIES-1:0]              event_now;
  logic [ENTRIES-1:0]              free_first;
  logic [EntryW-1:0]               free_index;
  logic [EntryW-1:0]               park_index;
  logic                            issue;

  // AGE ORDER
  // Only the upper triangle is stored. Any two valid entries were parked one after the
  // other, so the lower half is its complement.
  always_comb begin
    for (int unsigned row = 0; row < ENTRIES; row++) begin
      for (int unsigned col = 0; col < ENTRIES; col++) begin
        if (row < col) begin
          older[row][col] = first_q[pair_bit(row, col)];
        end else if (row > col) begin
          older[row][col] = !first_q[pair_bit(col, row)];
        end else begin
          older[row][col] = 1'b0;
        end
      end
    end
  end

  assign older_o = older;

  // WAKE EVENTS
  // Releases and commits reach the wake-up a cycle later through registers, so the offer
  // below starts from flops. A release in the cycle of a park is thus seen against the new
  // entry. One in the cycle before is the commit decision's business (woken at park). The
  // release of an entry wakes its line waiters, and a park woken at commit its own entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_freed_q <= '0;
      wb_freed_q   <= '0;
      wb_spare_q   <= '0;
    end else begin
      mshr_freed_q <= mshr_freed_i;
      wb_freed_q   <= wb_freed_i;
      wb_spare_q   <= wb_spare_i;
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      miss[entry]      = parked_miss(wait_q[entry].kind);
      event_now[entry] = wait_met(wait_q[entry], mshr_freed_q, wb_freed_q, wb_spare_q) ||
                         (late_release_q && (wait_q[entry].kind == WAIT_LINE) &&
                          (EntryW'(wait_q[entry].index) == late_entry_q)) ||
                         (late_woken_q && (EntryW'(entry) == late_entry_q)) ||
                         (keep_wake_i && (EntryW'(entry) == keep_wake_entry_i));
    end
  end

  assign live = valid_q & ~busy_q;

  // FREE ENTRY FOR A NEW PARK
  assign free_first = ~valid_q & (valid_q + 1'b1);
  assign free_index = encode(free_first);
  assign park_index = park_new_i ? free_index : park_entry_i;

  // NEXT OFFER
  // The offer is registered, so it is chosen a cycle ahead from the queue state and the
  // wake events. Entries changed by the commit of this cycle are busy or invalid now and are
  // first offered in the cycle after next. The issue decision of T0 comes late, so it does
  // not enter the offer register at all. The cycle after an issue has no offer instead,
  // because the register may still hold the entry that issued.
  logic [ENTRIES-1:0] awake;
  logic [ENTRIES-1:0] barrier;         // parked miss or replaying
  logic [ENTRIES-1:0] blocked;         // a barrier is older
  logic [ENTRIES-1:0] candidate;
  logic [ENTRIES-1:0] candidate_older;
  logic [ENTRIES-1:0] offer_next;

  assign offer   = offer_q & {ENTRIES{!issued_q}};
  assign issue   = (|offer) && issue_ready_i;
  assign awake   = live & (woken_q | event_now);
  assign barrier = valid_q & (miss | busy_q);

  // A parked miss may replay only with no older barrier, so at most one is a candidate.
  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      blocked[entry] = 1'b0;
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        blocked[entry] |= barrier[other] && older[other][entry];
      end
    end
  end

  assign candidate = awake & ~(miss & blocked);

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      candidate_older[entry] = 1'b0;
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        candidate_older[entry] |= candidate[other] && older[other][entry];
      end
    end
  end

  assign offer_next = candidate & ~candidate_older;

  // KEEP CANDIDATE
  // Only the oldest barrier can replay next, so a write-back entry is kept for it alone, and
  // only when it is a parked miss that found no entry.
  logic [ENTRIES-1:0] keep_candidate;

  assign keep_candidate = valid_q & miss & wb_need_q & ~blocked;
  assign keep_valid_o   = |keep_candidate;
  assign keep_entry_o   = encode(keep_candidate);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q  <= '0;
      issued_q <= 1'b0;
    end else begin
      offer_q  <= offer_next;
      issued_q <= issue;
    end
  end

  // The line is selected with the one-hot offer, which maps to far fewer cells than an
  // indexed read.
  always_comb begin
    issue_line_o = '0;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      issue_line_o |= {LA_W{offer_q[entry]}} & line_q[entry];
    end
  end

  assign issue_valid_o = |offer;
  assign issue_entry_o = encode(offer_q);
  assign issue_set_o   = set_of(issue_line_o, SLICE_BITS);

  // PAYLOAD ARRAY
  // The candidate is read in every cycle that there is one, so the read does not wait for
  // the issue decision at T0.
  slc_ram_1r1w #(
    .WIDTH ($bits(replay_payload_t)),
    .DEPTH (ENTRIES),
    .MACRO (1'b1)
  ) u_payload_ram (
    .clk_i   (clk_i),
    .we_i    (park_valid_i && park_new_i),
    .waddr_i (free_index),
    .wdata_i (payload_of(park_req_i)),
    .re_i    (issue_valid_o),
    .raddr_i (issue_entry_o),
    .rdata_o (payload_o)
  );

  // LINE CAM
  // Every parked line maps to this slice, so its low SLICE_BITS follow from the rest through
  // the slice hash and are not compared.
  logic [ENTRIES-1:0] cam_self;
  logic [ENTRIES-1:0] cam_older;

  assign cam_self = {ENTRIES{cam_replay_i}} & (ENTRIES'(1) << cam_entry_i);

  always_comb begin
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      cam_older[entry] = !cam_replay_i;
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        cam_older[entry] |= cam_self[other] && older[entry][other];
      end
      cam_match_o[entry] = valid_q[entry] && cam_older[entry] &&
                           (line_q[entry][LA_W-1:SLICE_BITS] == cam_line_i[LA_W-1:SLICE_BITS]);
    end
  end

  assign count_o = count_q;

  // STATE
  // A park clears the woken bit. The wake-up of a woken park arrives through the late
  // registers, so it is seen by the offer and the state in the same cycle.
  logic [ENTRIES-1:0] valid_d;
  logic [ENTRIES-1:0] busy_d;
  logic [ENTRIES-1:0] woken_d;

  always_comb begin
    valid_d = valid_q;
    busy_d  = busy_q;
    woken_d = woken_q | (live & event_now);
    if (issue) begin
      busy_d  = busy_d | offer;
      woken_d = woken_d & ~offer;
    end
    if (park_valid_i) begin
      valid_d[park_index] = 1'b1;
      busy_d[park_index]  = 1'b0;
      woken_d[park_index] = 1'b0;
    end
    if (release_valid_i) begin
      valid_d[release_entry_i] = 1'b0;
      busy_d[release_entry_i]  = 1'b0;
      woken_d[release_entry_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      busy_q         <= '0;
      woken_q        <= '0;
      late_release_q <= 1'b0;
      late_woken_q   <= 1'b0;
      late_replay_q  <= 1'b0;
      late_entry_q   <= '0;
      count_q        <= '0;
    end else begin
      valid_q        <= valid_d;
      busy_q         <= busy_d;
      woken_q        <= woken_d;
      late_release_q <= release_valid_i;
      late_woken_q   <= park_valid_i && park_woken_i;
      late_replay_q  <= release_valid_i || (park_valid_i && !park_new_i);
      late_entry_q   <= release_valid_i ? release_entry_i : park_index;
      count_q        <= count_q + (EntryW + 1)'(park_valid_i && park_new_i) -
                        (EntryW + 1)'(release_valid_i);
    end
  end

  // Lines, waits and age are not reset, they are read only for valid entries.
  always_ff @(posedge clk_i) begin
    if (park_valid_i) begin
      wait_q[park_index]    <= '{kind: park_wait_i, index: park_index_i};
      wb_need_q[park_index] <= park_wb_i;
    end
    if (park_valid_i && park_new_i) begin
      line_q[park_index] <= park_req_i.line;
      for (int unsigned low = 0; low < ENTRIES; low++) begin
        for (int unsigned high = low + 1; high < ENTRIES; high++) begin
          if (park_index == EntryW'(high)) first_q[pair_bit(low, high)] <= 1'b1;
          if (park_index == EntryW'(low)) first_q[pair_bit(low, high)] <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
  // An entry is ready when it is woken, and a parked miss only with no older barrier. An
  // entry that left the barriers in the last cycle still counts, because the offer is
  // chosen a cycle ahead. The cycle after an issue has no offer.
  logic [ENTRIES-1:0] barrier_seen;
  logic [ENTRIES-1:0] ready;
  logic [ENTRIES-1:0] offer_older;    // the offered entry is older
  logic [ENTRIES-1:0] release_older;  // older than the released entry
  logic [ENTRIES-1:0] release_select;

  assign release_select = ENTRIES'(1) << release_entry_i;

  always_comb begin
    barrier_seen = barrier;
    if (late_replay_q) barrier_seen[late_entry_q] = 1'b1;
    for (int unsigned entry = 0; entry < ENTRIES; entry++) begin
      ready[entry]         = live[entry] && woken_q[entry];
      offer_older[entry]   = 1'b0;
      release_older[entry] = 1'b0;
      for (int unsigned other = 0; other < ENTRIES; other++) begin
        if (miss[entry] && barrier_seen[other] && older[other][entry]) ready[entry] = 1'b0;
        if (offer[other] && older[other][entry]) offer_older[entry] = 1'b1;
        if (release_select[other] && older[entry][other]) release_older[entry] = 1'b1;
      end
    end
  end

  // verilog_format: off
  `SLC_ASSERT(no_overflow_a, park_valid_i && park_new_i |-> !(&valid_q))
  `SLC_ASSERT(count_matches_a, count_q == (EntryW + 1)'($countones(valid_q)))
  `SLC_ASSERT(replay_park_owns_entry_a,
              park_valid_i && !park_new_i |-> valid_q[park_entry_i] && busy_q[park_entry_i])
  `SLC_ASSERT(release_owns_entry_a,
              release_valid_i |-> valid_q[release_entry_i] && busy_q[release_entry_i])
  `SLC_ASSERT(park_and_release_a, !(park_valid_i && release_valid_i))
  `SLC_ASSERT(offer_onehot_a, $onehot0(offer_q))

  // Age order: the offer is the oldest ready entry, and it is there whenever one is ready.
  `SLC_ASSERT(issue_oldest_ready_a,
              issue_valid_o |-> ((ready & offer) != '0) && ((ready & ~offer & ~offer_older) == '0))
  `SLC_ASSERT(issue_candidate_a, !issued_q |-> issue_valid_o == (|ready))

  // Miss order: a parked miss replays with no older parked miss or replay, and leaves the
  // queue with no older parked miss left behind it.
  `SLC_ASSERT(miss_issue_order_a, issue && ((offer & miss) != '0) |-> (offer & blocked) == '0)
  `SLC_ASSERT(miss_release_order_a,
              release_valid_i && miss[release_entry_i] |-> (valid_q & miss & release_older) == '0)
  `SLC_ASSERT(one_miss_replaying_a, $onehot0(busy_q & miss))
  `SLC_ASSERT(one_keep_candidate_a, $onehot0(keep_candidate))
  `SLC_ASSERT(wb_need_is_miss_a, park_valid_i && park_wb_i |-> parked_miss(park_wait_i))
  // verilog_format: on

endmodule
