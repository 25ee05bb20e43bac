// Replay queue of parked ops, with the free entries and the kept write-back entry they wait for.
module slc_tagpipe_park
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
#(
  parameter int unsigned SLICE_BITS = 3
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,

  // Releases of MSHRs and write-back entries
  input  logic [MSHRS-1:0]                  mshr_freed_i,
  input  logic [WBS-1:0]                    wb_freed_i,
  output logic                              mshr_freed_recent_o,  // a release in the last cycle
  output logic                              any_freed_recent_o,

  // Flush step waiting for a write-back release
  input  logic                              flush_wait_i,
  output logic                              grant_flush_o,

  // Op in T4 and its decision
  input  logic                              fire_i,
  input  logic                              t4_valid_i,
  // Stage records are shared with the pipe, and the queue takes only some fields.
  /* verilator lint_off UNUSEDSIGNAL */
  input  pipe_op_t                          t4_op_i,
  input  decision_t                         decision_i,
  /* verilator lint_on UNUSEDSIGNAL */

  // Lowest free entries, or the kept entry for its owner
  output logic                              mshr_free_valid_o,
  output logic [MSHR_W-1:0]                 mshr_free_index_o,
  output logic                              wb_free_valid_o,
  output logic [WB_W-1:0]                   wb_free_index_o,

  // Replay issue
  output logic                              issue_valid_o,
  output logic [REPLAY_W-1:0]               issue_entry_o,
  output line_addr_t                        issue_line_o,
  output logic [SET_W-1:0]                  issue_set_o,
  input  logic                              issue_ready_i,
  output replay_payload_t                   payload_o,
  output logic [REPLAY_W:0]                 count_o,

  // Parked ops of the line in T2
  input  line_addr_t                        cam_line_i,
  input  logic                              cam_replay_i,
  input  logic [REPLAY_W-1:0]               cam_entry_i,
  output logic [REPLAYS-1:0]                cam_match_o,
  output logic [REPLAYS-1:0][REPLAYS-1:0]   older_o
);

  `include "slc_assert.svh"

  // FREE ENTRIES AND KEPT ENTRY
  // The free vectors are held here and picked from at T4. A write-back release can be kept
  // for one waiter, which only that owner sees: the flush step marked at issue or the replay
  // of the parked op it was kept for. Every other op sees the free vector, which leaves it out.
  logic                wb_free_valid;
  logic [WB_W-1:0]     wb_free_index;
  logic                kept_valid;
  logic [WB_W-1:0]     kept_index;
  logic                kept_flush;
  logic [REPLAY_W-1:0] kept_entry;
  logic                grant_replay;
  logic [WBS-1:0]      wb_spare;
  logic                keep_replay_valid;
  logic [REPLAY_W-1:0] keep_replay_entry;
  logic                keep_owner;

  slc_tagpipe_alloc u_alloc (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .mshr_freed_i      (mshr_freed_i),
    .wb_freed_i        (wb_freed_i),
    .mshr_take_i       (fire_i && decision_i.alloc_mshr),
    .mshr_take_index_i (decision_i.mshr),
    .wb_take_i         (fire_i && decision_i.alloc_wb),
    .wb_take_index_i   (decision_i.wb),
    .owner_commit_i    (fire_i && keep_owner),
    .mshr_merge_i      (fire_i && (decision_i.outcome == OUT_RD_MERGE)),
    .mshr_merge_index_i(decision_i.mshr),
    .wb_forward_i      (fire_i && (decision_i.outcome == OUT_RD_FORWARD)),
    .wb_forward_index_i(decision_i.wb),
    .mshr_free_valid_o (mshr_free_valid_o),
    .mshr_free_index_o (mshr_free_index_o),
    .wb_free_valid_o   (wb_free_valid),
    .wb_free_index_o   (wb_free_index),
    .flush_wait_i      (flush_wait_i),
    .replay_wait_i     (keep_replay_valid),
    .replay_entry_i    (keep_replay_entry),
    .kept_valid_o      (kept_valid),
    .kept_index_o      (kept_index),
    .kept_flush_o      (kept_flush),
    .kept_entry_o      (kept_entry),
    .grant_flush_o     (grant_flush_o),
    .grant_replay_o    (grant_replay),
    .spare_o           (wb_spare)
  );

  assign keep_owner      = kept_valid && (kept_flush ? t4_op_i.keeper :
                                          (t4_op_i.replay && (t4_op_i.entry == kept_entry)));
  assign wb_free_valid_o = keep_owner || wb_free_valid;
  assign wb_free_index_o = keep_owner ? kept_index : wb_free_index;

  // REPLAY QUEUE
  logic                keep_candidate_valid;
  logic [REPLAY_W-1:0] keep_candidate_entry;

  slc_replay #(
    .SLICE_BITS(SLICE_BITS)
  ) u_replay (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .park_valid_i    (fire_i && decision_i.park),
    .park_new_i      (!t4_op_i.replay),
    .park_entry_i    (t4_op_i.entry),
    .park_req_i      (t4_op_i.req),
    .park_wait_i     (decision_i.wait_kind),
    .park_index_i    (decision_i.wait_index),
    .park_woken_i    (decision_i.woken),
    .park_wb_i       (decision_i.wait_wb),
    .release_valid_i (fire_i && t4_op_i.replay && !decision_i.park),
    .release_entry_i (t4_op_i.entry),
    .issue_valid_o   (issue_valid_o),
    .issue_entry_o   (issue_entry_o),
    .issue_line_o    (issue_line_o),
    .issue_set_o     (issue_set_o),
    .issue_ready_i   (issue_ready_i),
    .payload_o       (payload_o),
    .cam_line_i      (cam_line_i),
    .cam_replay_i    (cam_replay_i),
    .cam_entry_i     (cam_entry_i),
    .cam_match_o     (cam_match_o),
    .older_o         (older_o),
    .mshr_freed_i    (mshr_freed_i),
    .wb_freed_i      (wb_freed_i),
    .wb_spare_i      (wb_spare),
    .keep_wake_i     (grant_replay),
    .keep_wake_entry_i (kept_entry),
    .keep_valid_o    (keep_candidate_valid),
    .keep_entry_o    (keep_candidate_entry),
    .count_o         (count_o)
  );

  // A parked op in T4 gets no new keep, so that a keep never outlives its owner's commit.
  assign keep_replay_valid = keep_candidate_valid &&
                             !(t4_valid_i && t4_op_i.replay &&
                               (t4_op_i.entry == keep_candidate_entry));
  assign keep_replay_entry = keep_candidate_entry;

  // RECENT RELEASES
  logic mshr_freed_recent_q;
  logic any_freed_recent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_freed_recent_q <= 1'b0;
      any_freed_recent_q  <= 1'b0;
    end else begin
      mshr_freed_recent_q <= |mshr_freed_i;
      any_freed_recent_q  <= (|mshr_freed_i) || (|wb_spare);
    end
  end

  assign mshr_freed_recent_o = mshr_freed_recent_q;
  assign any_freed_recent_o  = any_freed_recent_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(new_park_has_entry_a,
              fire_i && decision_i.park && !t4_op_i.replay |-> count_o < (REPLAY_W + 1)'(REPLAYS))
  `SLC_ASSERT(kept_only_for_owner_a,
              fire_i && decision_i.alloc_wb && kept_valid && (decision_i.wb == kept_index) |->
              keep_owner)
  `SLC_ASSERT(owner_uses_kept_a, fire_i && decision_i.alloc_wb && keep_owner |->
                                 decision_i.wb == kept_index)
  // verilog_format: on

endmodule
