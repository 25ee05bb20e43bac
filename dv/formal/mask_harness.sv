// Formal harness of mask compliance on the unit that owns the victim choice.
//
// The T3 lookup (slc_tagpipe_lookup, with the victim choice of slc_repl) reads the partition
// tables for the op in T3 and holds the record of that lookup while the op waits in T4. The
// commit decision (slc_tagpipe_decide) allocates from that record. The property: whenever a
// commit allocates a way, the way lies in the requester's way mask as the tables gave it in
// the cycle the op moved from T3 to T4, however long the op then waits and however the
// tables change meanwhile. The harness samples that mask itself.
//
// Every input is free. The only assumptions are the pipe's rules for the T4 stage: an op
// moves into T4 only when T4 is empty or commits in the same cycle, and only an op in T4
// commits. Everything else the decision reads at T4 (the op, its hazards, the free lists,
// the focus entry) is left unconstrained, so the property holds for whatever T4 presents.
module mask_harness
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
#(
  parameter int unsigned SLICE_BITS = 1,
  parameter bit          HAS_STAMP  = 1'b1
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic [SLICE_W-1:0]              slice_index_i,

  // T3
  input  logic                            t3_valid_i,
  input  pipe_op_t                        t3_op_i,
  input  hazard_t                         t3_hazard_i,
  input  part_tables_t                    tables_i,
  input  flush_cmd_t                      flush_sel_i,
  input  tag_set_t                        entries_i,
  input  logic [PLRU_W-1:0]               plru_i,
  input  logic [REPLAYS-1:0][REPLAYS-1:0] replay_older_i,
  input  logic [PARTS-1:0][EPOCH_W-1:0]   e_cur_i,
  input  logic [PARTS-1:0][EPOCH_W-1:0]   e_prev_i,
  input  logic [SET_W:0]                  walk_ptr_i,
  input  logic                            walked_i,
  input  logic [WAYS-1:0]                 restamped_i,
  input  logic                            move_i,

  // T4
  input  logic                            fire_i,
  input  pipe_op_t                        t4_op_i,
  input  hazard_t                         t4_hazard_i,
  input  tag_err_t                        tag_err_i,
  input  logic [WAY_W-1:0]                focus_way_i,
  input  tag_entry_t                      focus_entry_i,
  input  logic                            hit_stale_i,
  input  logic [STAMP_W-1:0]              hit_view_i,
  input  logic                            mshr_free_valid_i,
  input  logic [MSHR_W-1:0]               mshr_free_index_i,
  input  logic                            wb_free_valid_i,
  input  logic [WB_W-1:0]                 wb_free_index_i,
  input  logic                            excl_live_i,
  input  logic                            mshr_freed_recent_i,
  input  logic                            any_freed_recent_i
);

  lookup_t         t4_lookup;
  decision_t       decision;
  logic            t4_valid_q;
  logic [WAYS-1:0] mask_q;      // requester's mask as read when its op moved into T4
  logic [WAYS-1:0] allocated;

  slc_tagpipe_lookup #(
    .SLICE_BITS (SLICE_BITS),
    .HAS_STAMP  (HAS_STAMP)
  ) u_lookup (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slice_index_i  (slice_index_i),
    .valid_i        (t3_valid_i),
    .op_i           (t3_op_i),
    .hazard_i       (t3_hazard_i),
    .tables_i       (tables_i),
    .flush_sel_i    (flush_sel_i),
    .entries_i      (entries_i),
    .plru_i         (plru_i),
    .replay_older_i (replay_older_i),
    .e_cur_i        (e_cur_i),
    .e_prev_i       (e_prev_i),
    .walk_ptr_i     (walk_ptr_i),
    .walked_i       (walked_i),
    .restamped_i    (restamped_i),
    .move_i         (move_i),
    .t4_o           (t4_lookup)
  );

  slc_tagpipe_decide #(
    .SLICE_BITS (SLICE_BITS),
    .HAS_STAMP  (HAS_STAMP)
  ) u_decide (
    .op_i                (t4_op_i),
    .hazard_i            (t4_hazard_i),
    .lookup_i            (t4_lookup),
    .tag_err_i           (tag_err_i),
    .focus_way_i         (focus_way_i),
    .focus_entry_i       (focus_entry_i),
    .hit_stale_i         (hit_stale_i),
    .hit_view_i          (hit_view_i),
    .flush_sel_i         (flush_sel_i),
    .mshr_free_valid_i   (mshr_free_valid_i),
    .mshr_free_index_i   (mshr_free_index_i),
    .wb_free_valid_i     (wb_free_valid_i),
    .wb_free_index_i     (wb_free_index_i),
    .excl_live_i         (excl_live_i),
    .mshr_freed_recent_i (mshr_freed_recent_i),
    .any_freed_recent_i  (any_freed_recent_i),
    .decision_o          (decision)
  );

  // T4 OCCUPANCY AND THE SAMPLED MASK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t4_valid_q <= 1'b0;
    end else if (move_i) begin
      t4_valid_q <= 1'b1;
    end else if (fire_i) begin
      t4_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move_i) mask_q <= tables_i.entry[t3_op_i.req.part].ways;
  end

  assign allocated = WAYS'(1) << decision.way;

  // INTERFACE RULES
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_ni);
    assume (!move_i || !t4_valid_q || fire_i);
    assume (!fire_i || t4_valid_q);
  end

  // PROPERTY
  // Against the mask the harness sampled, and in the form of the RTL assertion
  // victim_in_mask_a in slc_tagpipe, against the mask kept in the lookup record.
  always_ff @(posedge clk_i) begin
    if (rst_ni && fire_i && decision.ev_install) begin
      assert ((allocated & mask_q) != '0);
      assert ((allocated & t4_lookup.mask) != '0);
    end
  end

endmodule
