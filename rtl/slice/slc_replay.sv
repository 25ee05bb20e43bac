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

  typedef struct packed {
    wait_e                   kind;
    logic [WAIT_INDEX_W-1:0] index;
  } wait_t;

  logic [REPLAYS-1:0]                valid_q;
  logic [REPLAYS-1:0]                busy_q;   // replaying, between issue and commit
  logic [REPLAYS-1:0]                woken_q;
  wait_t [REPLAYS-1:0]               wait_q;
  line_addr_t [REPLAYS-1:0]          line_q;
  logic [REPLAYS-1:0][REPLAYS-1:0]   older_q;  // [i][j]: i parked before j
  logic [REPLAY_W:0]                 count_q;

  logic [REPLAYS-1:0]                event_now;
  logic [REPLAYS-1:0]                ready;
  logic [REPLAYS-1:0]                free_first;
  logic [REPLAY_W-1:0]               free_index;
  logic [REPLAY_W-1:0]               park_index;
  logic                              park_event;
  logic                              issue;

  function automatic logic wait_met(wait_t waiting, logic [MSHRS-1:0] freed_mshrs,
                                    logic [WBS-1:0] freed_wbs, logic released,
                                    logic [REPLAY_W-1:0] released_entry);
    case (waiting.kind)
      WAIT_ANY_MSHR: return (|freed_mshrs) || (|freed_wbs);
      WAIT_SET:      return |freed_mshrs;
      WAIT_MSHR:     return freed_mshrs[MSHR_W'(waiting.index)];
      WAIT_WB:       return freed_wbs[WB_W'(waiting.index)];
      WAIT_LINE:     return released && (REPLAY_W'(waiting.index) == released_entry);
      default:       return 1'b1;
    endcase
  endfunction

  // WAKE EVENTS
  always_comb begin
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      event_now[entry] = wait_met(wait_q[entry], mshr_freed_i, wb_freed_i, release_valid_i,
                                  release_entry_i);
    end
    park_event = wait_met('{kind: park_wait_i, index: park_index_i}, mshr_freed_i, wb_freed_i,
                          1'b0, '0);
  end

  // OLDEST READY ENTRY
  // The candidate is picked from the next state and registered, so the issue choice at T0
  // starts from flops. It is the same entry the current state would give.
  logic [REPLAYS-1:0]              valid_d;
  logic [REPLAYS-1:0]              busy_d;
  logic [REPLAYS-1:0]              woken_d;
  logic [REPLAYS-1:0][REPLAYS-1:0] older_d;
  logic [REPLAYS-1:0]              ready_d;
  logic [REPLAYS-1:0]              oldest_d;
  logic [REPLAY_W-1:0]             entry_d;
  logic                            issue_valid_q;
  logic [REPLAY_W-1:0]             issue_entry_q;

  assign ready = valid_q & woken_q & ~busy_q;

  always_comb begin
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      oldest_d[entry] = ready_d[entry];
      for (int unsigned other = 0; other < REPLAYS; other++) begin
        if (other != entry && ready_d[other] && older_d[other][entry]) oldest_d[entry] = 1'b0;
      end
    end
    entry_d = '0;
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      if (oldest_d[entry]) entry_d = REPLAY_W'(entry);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_entry_q <= '0;
    end else begin
      issue_valid_q <= |ready_d;
      issue_entry_q <= entry_d;
    end
  end

  assign issue_valid_o = issue_valid_q;
  assign issue_entry_o = issue_entry_q;
  assign issue_line_o  = line_q[issue_entry_o];
  assign issue_set_o   = set_of(line_q[issue_entry_o], SLICE_BITS);
  assign issue         = issue_valid_o && issue_ready_i;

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

  // FREE ENTRY FOR A NEW PARK
  assign free_first = ~valid_q & (valid_q + 1'b1);

  always_comb begin
    free_index = '0;
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      if (free_first[entry]) free_index = REPLAY_W'(entry);
    end
  end

  assign park_index = park_new_i ? free_index : park_entry_i;

  // LINE CAM
  always_comb begin
    for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
      cam_match_o[entry] = valid_q[entry] && (line_q[entry] == cam_line_i) &&
                           (!cam_replay_i ||
                            (REPLAY_W'(entry) != cam_entry_i && older_q[entry][cam_entry_i]));
    end
  end

  assign older_o = older_q;
  assign count_o = count_q;

  // STATE
  always_comb begin
    valid_d = valid_q;
    busy_d  = busy_q;
    woken_d = woken_q;
    older_d = older_q;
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
      woken_d[park_index] = park_woken_i || park_event;
      if (park_new_i) begin
        for (int unsigned entry = 0; entry < REPLAYS; entry++) begin
          older_d[entry][park_index] = 1'b1;
          older_d[park_index][entry] = 1'b0;
        end
      end
    end
    if (release_valid_i) begin
      valid_d[release_entry_i] = 1'b0;
      busy_d[release_entry_i]  = 1'b0;
      woken_d[release_entry_i] = 1'b0;
    end
    ready_d = valid_d & woken_d & ~busy_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      busy_q  <= '0;
      woken_q <= '0;
      count_q <= '0;
    end else begin
      valid_q <= valid_d;
      busy_q  <= busy_d;
      woken_q <= woken_d;
      count_q <= count_q + (REPLAY_W + 1)'(park_valid_i && park_new_i) -
                 (REPLAY_W + 1)'(release_valid_i);
    end
  end

  // Lines and age are not reset, they are read only for valid entries.
  always_ff @(posedge clk_i) begin
    older_q <= older_d;
    if (park_valid_i) begin
      wait_q[park_index] <= '{kind: park_wait_i, index: park_index_i};
      if (park_new_i) line_q[park_index] <= park_req_i.line;
    end
  end

  // ASSERTIONS
  `SLC_ASSERT(no_overflow_a, park_valid_i && park_new_i |-> !(&valid_q))
  `SLC_ASSERT(count_matches_a, count_q == (REPLAY_W + 1)'($countones(valid_q)))
  `SLC_ASSERT(replay_park_owns_entry_a,
              park_valid_i && !park_new_i |-> valid_q[park_entry_i] && busy_q[park_entry_i])
  `SLC_ASSERT(release_owns_entry_a,
              release_valid_i |-> valid_q[release_entry_i] && busy_q[release_entry_i])
  `SLC_ASSERT(park_and_release_a, !(park_valid_i && release_valid_i))
  `SLC_ASSERT(issue_oldest_ready_a,
              issue |-> ((ready & ~older_q[issue_entry_o] & ~(REPLAYS'(1) << issue_entry_o)) == '0))
  `SLC_ASSERT(issue_candidate_a, issue_valid_o == (|ready))
  `SLC_ASSERT(issue_ready_entry_a, issue_valid_o |-> ready[issue_entry_o])

endmodule
