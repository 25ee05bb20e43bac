// Replay queue of parked line ops, woken by the event each one waits for and issued oldest first.
module slc_replay
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
#(
  parameter int unsigned SLICE_BITS = 3
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // Park and release at commit
  input  logic                               park_valid_i,
  input  logic                               park_new_i,     // first park, takes a free entry
  input  logic [REPLAY_W-1:0]                park_entry_i,   // entry of a replayed op
  input  req_t                               park_req_i,
  input  wait_e                              park_wait_i,
  input  logic [WAIT_INDEX_W-1:0]            park_index_i,
  input  logic                               park_woken_i,
  input  logic                               release_valid_i,
  input  logic [REPLAY_W-1:0]                release_entry_i,

  // Issue at T0, the rest of the request follows a cycle later
  output logic                               issue_valid_o,
  output logic [REPLAY_W-1:0]                issue_entry_o,
  output line_addr_t                         issue_line_o,
  output logic [SET_W-1:0]                   issue_set_o,
  input  logic                               issue_ready_i,
  output replay_payload_t                    payload_o,

  // Line CAM at T1: parked ops older than the looked-up op
  input  line_addr_t                         cam_line_i,
  input  logic                               cam_replay_i,
  input  logic [REPLAY_W-1:0]                cam_entry_i,
  output logic [REPLAYS-1:0]                 cam_match_o,
  output logic [REPLAYS-1:0][REPLAYS-1:0]    older_o,

  // Wake events
  input  logic [MSHRS-1:0]                   mshr_freed_i,
  input  logic [WBS-1:0]                     wb_freed_i,

  output logic [REPLAY_W:0]                  count_o
);

  `include "slc_assert.svh"

  localparam int unsigned Pairs = REPLAYS * (REPLAYS - 1) / 2;

  typedef struct packed {
    wait_e                   kind;
    logic [WAIT_INDEX_W-1:0] index;
  } wait_t;

  // Bit of the pair (low, high) in the age triangle, low < high
  function automatic int unsigned pair_bit(int unsigned low, int unsigned high);
    return low * (2 * REPLAYS - low - 1) / 2 + (high - low - 1);
  endfunction

  logic [REPLAYS-1:0]                valid_q;
  logic [REPLAYS-1:0]                busy_q;   // replaying, between issue and commit
  logic [REPLAYS-1:0]                woken_q;
  logic                              late_woken_q;  // last park woken by an event of its cycle
  logic [REPLAY_W-1:0]               late_entry_q;
  logic [REPLAYS-1:0]                woken;
  wait_t [REPLAYS-1:0]               wait_q;
  line_addr_t [REPLAYS-1:0]          line_q;
  logic [Pairs-1:0]                  first_q;  // low entry of the pair parked first
  logic [REPLAY_W:0]                 count_q;
  logic                              quiet_valid_q;  // choice without a woken park
  logic [REPLAY_W-1:0]               quiet_entry_q;
  logic [REPLAY_W-1:0]               park_entry_q;   // choice with one
  logic                              park_ready_q;

  logic [REPLAYS-1:0][REPLAYS-1:0]   older;    // [i][j]: i parked before j
  logic [REPLAYS-1:0]                resource_event;
  logic [REPLAYS-1:0]                line_event;
  logic [REPLAYS-1:0]                event_now;
  logic [REPLAYS-1:0]                ready;
  logic [REPLAYS-1:0]                free_first;
  logic [REPLAY_W-1:0]               free_index;
  logic [REPLAY_W-1:0]               park_index;
  logic [REPLAYS-1:0]                park_select;
  logic                              park_event;
  logic                              park_ready;
  logic                              issue;

  function automatic logic wait_met(wait_t waiting, logic [MSHRS-1:0] freed_mshrs,
                                    logic [WBS-1:0] freed_wbs);
    case (waiting.kind)
      WAIT_ANY_MSHR: return (|freed_mshrs) || (|freed_wbs);
      WAIT_SET:      return |freed_mshrs;
      WAIT_MSHR:     return freed_mshrs[MSHR_W'(waiting.index)];
      WAIT_WB:       return freed_wbs[WB_W'(waiting.index)];
      WAIT_LINE:     return 1'b0;
      default:       return 1'b1;
    endcase
  endfunction

  function automatic logic [REPLAY_W-1:0] encode(logic [REPLAYS-1:0] onehot);
    logic [REPLAY_W-1:0] index;
    index = '0;
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      if (onehot[entry]) index |= REPLAY_W'(entry);
    end
    return index;
  endfunction

  // AGE ORDER
  // Only the upper triangle is stored. Any two valid entries were parked one after the
  // other, so the lower half is its complement.
  always_comb begin
    for (int unsigned row = 0; row < REPLAYS; row++) begin
      for (int unsigned col = 0; col < REPLAYS; col++) begin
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
  // A line wait is matched against the released entry early, the release itself is late.
  always_comb begin
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      resource_event[entry] = wait_met(wait_q[entry], mshr_freed_i, wb_freed_i);
      line_event[entry]     = (wait_q[entry].kind == WAIT_LINE) &&
                              (REPLAY_W'(wait_q[entry].index) == release_entry_i);
    end
    park_event = wait_met('{kind: park_wait_i, index: park_index_i}, mshr_freed_i, wb_freed_i);
  end

  assign event_now  = resource_event | (line_event & {REPLAYS{release_valid_i}});

  // The wake of a park by an event in its own cycle reaches the woken bit a cycle later.
  assign woken = woken_q | ({REPLAYS{late_woken_q}} & (REPLAYS'(1) << late_entry_q));
  assign park_ready = park_valid_i && (park_woken_i || park_event);

  // FREE ENTRY FOR A NEW PARK
  assign free_first = ~valid_q & (valid_q + 1'b1);
  assign free_index = encode(free_first);

  assign park_index  = park_new_i ? free_index : park_entry_i;
  assign park_select = REPLAYS'(1) << park_index;

  // OLDEST READY ENTRY
  // The commit inputs and the issue at T0 settle last, so the oldest entry is found ahead
  // of them for each commit case (none, a release that wakes line waiters, a woken park)
  // and they only select. A released or re-parked entry is busy and a new park takes an
  // invalid one, so none of them is ready before the commit. The offered entry is kept out
  // of the age compare and added back when it does not issue.
  logic [REPLAYS-1:0]  issue_select;
  logic [REPLAYS-1:0]  live;
  logic [REPLAYS-1:0]  stay_ready;
  logic [REPLAYS-1:0]  line_ready;
  logic [REPLAYS-1:0]  older_ready;      // a ready entry other than the offered one is older
  logic [REPLAYS-1:0]  older_line;       // a line waiter is older
  logic [REPLAYS-1:0]  older_offered;    // the offered entry is older
  logic [REPLAYS-1:0]  older_quiet_q;
  logic [REPLAYS-1:0]  older_park_q;
  logic [REPLAYS-1:0]  offered_quiet;
  logic [REPLAYS-1:0]  offered_release;
  logic [REPLAYS-1:0]  offered_park;
  logic [REPLAYS-1:0]  older_than_park;  // older than the parking entry
  logic [REPLAYS-1:0]  older_kept;
  logic                ready_before_park;
  logic                park_first;
  logic [REPLAYS-1:0]  oldest_quiet;
  logic [REPLAYS-1:0]  oldest_release;
  logic [REPLAYS-1:0]  oldest_park;
  logic [REPLAY_W-1:0] entry_quiet;
  logic [REPLAY_W-1:0] entry_release;
  logic [REPLAY_W-1:0] entry_park;

  assign issue        = issue_valid_o && issue_ready_i;
  assign issue_select = {REPLAYS{issue_valid_o}} & (REPLAYS'(1) << issue_entry_o);
  assign live         = valid_q & ~busy_q;

  assign stay_ready = live & (woken | resource_event) & ~(issue_select & {REPLAYS{issue}});
  assign line_ready = live & line_event & ~(issue_select & {REPLAYS{issue}});

  always_comb begin
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      older_ready[entry]     = 1'b0;
      older_line[entry]      = 1'b0;
      older_than_park[entry] = 1'b0;
      for (int unsigned other = 0; other < REPLAYS; other++) begin
        older_ready[entry]     |= live[other] && (woken[other] || resource_event[other]) &&
                                  !issue_select[other] && older[other][entry];
        older_line[entry]      |= live[other] && line_event[other] && !issue_select[other] &&
                                  older[other][entry];
        older_than_park[entry] |= park_select[other] && older[entry][other];
      end
    end
  end

  assign older_kept = older_ready | (older_offered & {REPLAYS{!issue}});

  // A new park is the youngest entry.
  assign ready_before_park = park_new_i ? (|stay_ready) : (|(stay_ready & older_than_park));
  assign park_first        = !ready_before_park;

  assign oldest_quiet   = stay_ready & ~older_kept;
  assign oldest_release = (stay_ready | line_ready) & ~older_kept & ~older_line;
  assign oldest_park    = oldest_quiet & ({REPLAYS{park_new_i}} | older_than_park);

  assign entry_quiet   = encode(oldest_quiet);
  assign entry_release = encode(oldest_release);
  assign entry_park    = park_first ? park_index : encode(oldest_park);

  // ROW OF THE OFFERED ENTRY
  // The offered entry is the oldest ready one, so it is older than an entry exactly when
  // some ready entry is. That is registered with the choice instead of selecting its row
  // of the age order. A new park is younger than every ready entry.
  always_comb begin
    offered_quiet   = older_kept;
    offered_release = older_kept | older_line;
    offered_park    = older_kept | ({REPLAYS{!park_new_i}} & ~older_than_park & ~park_select);
    if (park_valid_i && park_new_i) begin
      offered_quiet[park_index] = |stay_ready;
      offered_park[park_index]  = |stay_ready;
    end
  end

  // A park woken by an event of its own cycle is known last, so both choices are
  // registered and the park selects between them after the flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      quiet_valid_q <= 1'b0;
      quiet_entry_q <= '0;
      older_quiet_q <= '0;
      park_ready_q  <= 1'b0;
      park_entry_q  <= '0;
      older_park_q  <= '0;
    end else begin
      if (release_valid_i) begin
        quiet_valid_q <= |(stay_ready | line_ready);
        quiet_entry_q <= entry_release;
        older_quiet_q <= offered_release;
      end else begin
        quiet_valid_q <= |stay_ready;
        quiet_entry_q <= entry_quiet;
        older_quiet_q <= offered_quiet;
      end
      park_ready_q <= park_ready;
      park_entry_q <= entry_park;
      older_park_q <= offered_park;
    end
  end

  assign issue_valid_o = park_ready_q || quiet_valid_q;
  assign issue_entry_o = park_ready_q ? park_entry_q : quiet_entry_q;
  assign older_offered = park_ready_q ? older_park_q : older_quiet_q;
  assign issue_line_o  = line_q[issue_entry_o];
  assign issue_set_o   = set_of(issue_line_o, SLICE_BITS);

  // PAYLOAD ARRAY
  // The candidate is read in every cycle that there is one, so the read does not wait for
  // the issue decision at T0.
  slc_ram_1r1w #(
    .WIDTH ($bits(replay_payload_t)),
    .DEPTH (REPLAYS),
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
  always_comb begin
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      cam_match_o[entry] = valid_q[entry] && (line_q[entry] == cam_line_i) &&
                           (!cam_replay_i ||
                            (REPLAY_W'(entry) != cam_entry_i && older[entry][cam_entry_i]));
    end
  end

  assign count_o = count_q;

  // STATE
  logic [REPLAYS-1:0] valid_d;
  logic [REPLAYS-1:0] busy_d;
  logic [REPLAYS-1:0] woken_d;

  always_comb begin
    valid_d = valid_q;
    busy_d  = busy_q;
    woken_d = woken;
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      if (valid_q[entry] && !busy_q[entry] && event_now[entry]) woken_d[entry] = 1'b1;
    end
    if (issue) begin
      busy_d[issue_entry_o]  = 1'b1;
      woken_d[issue_entry_o] = 1'b0;
    end
    if (park_valid_i) begin
      valid_d[park_index] = 1'b1;
      busy_d[park_index]  = 1'b0;
      woken_d[park_index] = park_woken_i;
    end
    if (release_valid_i) begin
      valid_d[release_entry_i] = 1'b0;
      busy_d[release_entry_i]  = 1'b0;
      woken_d[release_entry_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      busy_q       <= '0;
      woken_q      <= '0;
      late_woken_q <= 1'b0;
      late_entry_q <= '0;
      count_q      <= '0;
    end else begin
      valid_q      <= valid_d;
      busy_q       <= busy_d;
      woken_q      <= woken_d;
      late_woken_q <= park_valid_i && !park_woken_i && park_event;
      late_entry_q <= park_index;
      count_q      <= count_q + (REPLAY_W + 1)'(park_valid_i && park_new_i) -
                      (REPLAY_W + 1)'(release_valid_i);
    end
  end

  // Lines, waits and age are not reset, they are read only for valid entries.
  always_ff @(posedge clk_i) begin
    if (park_valid_i) begin
      wait_q[park_index] <= '{kind: park_wait_i, index: park_index_i};
    end
    if (park_valid_i && park_new_i) begin
      line_q[park_index] <= park_req_i.line;
      for (int unsigned low = 0; low < REPLAYS; low++) begin
        for (int unsigned high = low + 1; high < REPLAYS; high++) begin
          if (park_index == REPLAY_W'(high)) first_q[pair_bit(low, high)] <= 1'b1;
          if (park_index == REPLAY_W'(low)) first_q[pair_bit(low, high)] <= 1'b0;
        end
      end
    end
  end

  // ASSERTIONS
  assign ready = valid_q & woken & ~busy_q;

  `SLC_ASSERT(no_overflow_a, park_valid_i && park_new_i |-> !(&valid_q))
  `SLC_ASSERT(count_matches_a, count_q == (REPLAY_W + 1)'($countones(valid_q)))
  `SLC_ASSERT(replay_park_owns_entry_a,
              park_valid_i && !park_new_i |-> valid_q[park_entry_i] && busy_q[park_entry_i])
  `SLC_ASSERT(release_owns_entry_a,
              release_valid_i |-> valid_q[release_entry_i] && busy_q[release_entry_i])
  `SLC_ASSERT(park_and_release_a, !(park_valid_i && release_valid_i))
  `SLC_ASSERT(issue_oldest_ready_a,
              issue |-> ((ready & ~older[issue_entry_o] & ~(REPLAYS'(1) << issue_entry_o)) == '0))
  `SLC_ASSERT(issue_candidate_a, issue_valid_o == (|ready))
  `SLC_ASSERT(issue_ready_entry_a, issue_valid_o |-> ready[issue_entry_o])
  `SLC_ASSERT(offered_row_a, issue_valid_o |-> (older_offered & valid_q) ==
                                               (older[issue_entry_o] & valid_q))
  `SLC_ASSERT(age_antisymmetric_a,
              $onehot0(oldest_quiet) && $onehot0(oldest_release) && $onehot0(oldest_park))

endmodule
