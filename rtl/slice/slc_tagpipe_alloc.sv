// Free MSHRs and write-back entries of a slice, and the write-back entry kept for one waiter.
module slc_tagpipe_alloc
  import slc_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,

  // Releases, from the owners' flops
  input  logic [MSHRS-1:0]    mshr_freed_i,
  input  logic [WBS-1:0]      wb_freed_i,

  // Allocations of the commit in T4
  input  logic                mshr_take_i,
  input  logic [MSHR_W-1:0]   mshr_take_index_i,
  input  logic                wb_take_i,
  input  logic [WB_W-1:0]     wb_take_index_i,
  input  logic                owner_commit_i,     // the owner of the kept entry commits

  // Commits of T4 that extend the life of an entry
  input  logic                mshr_merge_i,       // a read merges into an MSHR
  input  logic [MSHR_W-1:0]   mshr_merge_index_i,
  input  logic                wb_forward_i,       // a read is forwarded from a write-back entry
  input  logic [WB_W-1:0]     wb_forward_index_i,

  // Lowest free entries, from the registered vectors
  output logic                mshr_free_valid_o,
  output logic [MSHR_W-1:0]   mshr_free_index_o,
  output logic                wb_free_valid_o,
  output logic [WB_W-1:0]     wb_free_index_o,

  // Waiters for a write-back release
  input  logic                flush_wait_i,       // a flush step found no entry
  input  logic                replay_wait_i,      // oldest parked miss that found no entry
  input  logic [REPLAY_W-1:0] replay_entry_i,

  // Kept entry, seen by its owner only
  output logic                kept_valid_o,
  output logic [WB_W-1:0]     kept_index_o,
  output logic                kept_flush_o,       // for the marked flush step
  output logic [REPLAY_W-1:0] kept_entry_o,       // else for the parked op in this entry
  output logic                grant_flush_o,      // first cycle of a keep, for the flush step
  output logic                grant_replay_o,     // first cycle of a keep, for a parked op
  output logic [WBS-1:0]      spare_o             // releases that no waiter keeps
);

  `include "slc_assert.svh"

  // HELD RELEASES
  // A read merge or forward decided at T4 reaches its unit in the next cycle, on the
  // registered commit record. A release pulse in that cycle was sent before the unit saw the
  // commit, and the entry then stays valid and is released again later. Such a pulse is
  // dropped here, so the entry is not handed out while it still serves the read.
  logic              mshr_merge_q;
  logic [MSHR_W-1:0] mshr_merge_index_q;
  logic              wb_forward_q;
  logic [WB_W-1:0]   wb_forward_index_q;
  logic [MSHRS-1:0]  mshr_held;
  logic [WBS-1:0]    wb_held;
  logic [MSHRS-1:0]  mshr_freed;
  logic [WBS-1:0]    wb_freed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_merge_q       <= 1'b0;
      mshr_merge_index_q <= '0;
      wb_forward_q       <= 1'b0;
      wb_forward_index_q <= '0;
    end else begin
      mshr_merge_q       <= mshr_merge_i;
      mshr_merge_index_q <= mshr_merge_index_i;
      wb_forward_q       <= wb_forward_i;
      wb_forward_index_q <= wb_forward_index_i;
    end
  end

  assign mshr_held  = {MSHRS{mshr_merge_q}} & (MSHRS'(1) << mshr_merge_index_q);
  assign wb_held    = {WBS{wb_forward_q}} & (WBS'(1) << wb_forward_index_q);
  assign mshr_freed = mshr_freed_i & ~mshr_held;
  assign wb_freed   = wb_freed_i & ~wb_held;

  // FREE VECTORS
  // A bit is set in the cycle after its release and cleared in the cycle after its commit,
  // so commits in consecutive cycles never see the same entry free.
  logic [MSHRS-1:0] mshr_free_q;
  logic [WBS-1:0]   wb_free_q;
  logic [MSHRS-1:0] mshr_take;
  logic [WBS-1:0]   wb_take;

  assign mshr_take = {MSHRS{mshr_take_i}} & (MSHRS'(1) << mshr_take_index_i);
  assign wb_take   = {WBS{wb_take_i}} & (WBS'(1) << wb_take_index_i);

  always_comb begin
    mshr_free_valid_o = |mshr_free_q;
    mshr_free_index_o = '0;
    for (int entry = MSHRS - 1; entry >= 0; entry--) begin
      if (mshr_free_q[entry]) mshr_free_index_o = MSHR_W'(entry);
    end
    wb_free_valid_o = |wb_free_q;
    wb_free_index_o = '0;
    for (int entry = WBS - 1; entry >= 0; entry--) begin
      if (wb_free_q[entry]) wb_free_index_o = WB_W'(entry);
    end
  end

  // KEEP
  // A released entry is kept for a flush step that waits for one or for the oldest parked
  // miss that waits for one, in turns when both wait. It stays out of the free vector until
  // its owner commits, so an op already in T1-T3 cannot take it at T4. An entry the owner
  // did not take comes back as if it had just been released, because parked ops may sleep
  // on it. The owner's commit is looked at in the next cycle, to keep T4 off this logic.
  logic                kept_valid_q;
  logic [WB_W-1:0]     kept_index_q;
  logic                kept_flush_q;
  logic [REPLAY_W-1:0] kept_entry_q;
  logic                last_flush_q;    // the last keep went to the flush step
  logic                keep_end_q;      // the owner committed in the last cycle
  logic                owner_took_q;    // and took the entry
  logic                grant_flush_q;
  logic                grant_replay_q;
  logic                returned;
  logic [WBS-1:0]      offered;
  logic                keep_open;
  logic                to_flush;
  logic                grant;
  logic [WB_W-1:0]     grant_index;
  logic [WBS-1:0]      granted;

  assign returned  = kept_valid_q && keep_end_q && !owner_took_q;
  assign keep_open = !kept_valid_q || keep_end_q;
  assign to_flush  = flush_wait_i && (!replay_wait_i || !last_flush_q);
  assign grant     = keep_open && (offered != '0) && (flush_wait_i || replay_wait_i);

  always_comb begin
    offered = wb_freed;
    if (returned) offered[kept_index_q] = 1'b1;
    grant_index = '0;
    for (int entry = WBS - 1; entry >= 0; entry--) begin
      if (offered[entry]) grant_index = WB_W'(entry);
    end
  end

  assign granted = {WBS{grant}} & (WBS'(1) << grant_index);
  assign spare_o = offered & ~granted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_free_q <= '1;
      wb_free_q   <= '1;
    end else begin
      mshr_free_q <= (mshr_free_q & ~mshr_take) | mshr_freed;
      wb_free_q   <= (wb_free_q & ~wb_take) | spare_o;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_valid_q   <= 1'b0;
      kept_index_q   <= '0;
      kept_flush_q   <= 1'b0;
      kept_entry_q   <= '0;
      last_flush_q   <= 1'b0;
      keep_end_q     <= 1'b0;
      owner_took_q   <= 1'b0;
      grant_flush_q  <= 1'b0;
      grant_replay_q <= 1'b0;
    end else begin
      keep_end_q     <= owner_commit_i;
      owner_took_q   <= owner_commit_i && wb_take_i;
      grant_flush_q  <= grant && to_flush;
      grant_replay_q <= grant && !to_flush;
      if (grant) begin
        kept_valid_q <= 1'b1;
        kept_index_q <= grant_index;
        kept_flush_q <= to_flush;
        kept_entry_q <= replay_entry_i;
        last_flush_q <= to_flush;
      end else if (keep_end_q) begin
        kept_valid_q <= 1'b0;
      end
    end
  end

  // The keep ends for the owner at its commit, a cycle before its state clears.
  assign kept_valid_o   = kept_valid_q && !keep_end_q;
  assign kept_index_o   = kept_index_q;
  assign kept_flush_o   = kept_flush_q;
  assign kept_entry_o   = kept_entry_q;
  assign grant_flush_o  = grant_flush_q;
  assign grant_replay_o = grant_replay_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The owner is issued at T0 behind installs, older woken replays, rewrites and urgent walk
  // steps only, and waits at T4 for the data unit, which together stay far below this window.
  localparam int unsigned KeepWindow = 4096;
  localparam int unsigned KeepAgeW = $clog2(KeepWindow + 1);

  logic [KeepAgeW-1:0] keep_age_q;
  logic                flush_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_age_q   <= '0;
      flush_wait_q <= 1'b0;
    end else begin
      flush_wait_q <= flush_wait_i;
      if (grant || !kept_valid_q) begin
        keep_age_q <= '0;
      end else if (keep_age_q != KeepAgeW'(KeepWindow)) begin
        keep_age_q <= keep_age_q + 1'b1;
      end
    end
  end

  // verilog_format: off
  `SLC_ASSERT(mshr_take_free_a, mshr_take_i |-> mshr_free_q[mshr_take_index_i])
  `SLC_ASSERT(mshr_release_busy_a, (mshr_freed_i & mshr_free_q) == '0)
  `SLC_ASSERT(wb_take_free_a,
              wb_take_i |-> wb_free_q[wb_take_index_i] ||
                            (owner_commit_i && kept_valid_o && wb_take_index_i == kept_index_q))
  `SLC_ASSERT(wb_release_busy_a, (wb_freed_i & wb_free_q) == '0)
  `SLC_ASSERT(wb_release_not_kept_a, kept_valid_q |-> !wb_freed_i[kept_index_q])
  `SLC_ASSERT(kept_not_free_a, kept_valid_q |-> !wb_free_q[kept_index_q])
  `SLC_ASSERT(kept_taken_by_owner_a,
              wb_take_i && kept_valid_o && wb_take_index_i == kept_index_q |-> owner_commit_i)
  `SLC_ASSERT(owner_takes_kept_a,
              owner_commit_i && wb_take_i |-> kept_valid_o && wb_take_index_i == kept_index_q)
  `SLC_ASSERT(owner_has_keep_a, owner_commit_i |-> kept_valid_o)
  `SLC_ASSERT(keep_window_a, kept_valid_q |-> keep_age_q < KeepAgeW'(KeepWindow))
  `SLC_ASSERT(grant_has_waiter_a, grant_flush_q |-> flush_wait_q)
  `SLC_COVER(keep_flush_c, grant_flush_q)
  `SLC_COVER(keep_replay_c, grant_replay_q)
  `SLC_COVER(keep_returned_c, returned)
  `SLC_COVER(keep_alternate_c, grant && flush_wait_i && replay_wait_i)
  `SLC_COVER(mshr_back_to_back_c, mshr_take_i && $past(mshr_take_i) &&
                                  $countones(mshr_free_q) == 1)
  `SLC_COVER(wb_back_to_back_c, wb_take_i && $past(wb_take_i) && $countones(wb_free_q) == 1)
  // verilog_format: on
`endif

endmodule
