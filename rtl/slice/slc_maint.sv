// Slice maintenance: reset initialization, the decay walker and the flush engine.
module slc_maint
  import slc_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  output logic             maint_valid_o,
  input  logic             maint_ready_i,   // from the tag pipeline's landing flop
  output maint_op_t        maint_o,
  output logic             init_done_o,
  // verilator lint_off UNUSEDSIGNAL
  input  commit_t          commit_i,   // only op, outcome, set and entries are looked at
  // verilator lint_on UNUSEDSIGNAL
  input  walk_cfg_t        walk_cfg_i,
  output logic             walk_late_o,
  input  flush_cmd_t       flush_i,
  output flush_cmd_t       flush_sel_o,
  output logic             flush_mark_o,
  output logic             flush_done_o,    // toggle of the last command finished
  input  logic [MSHRS-1:0] mshr_marked_i,
  input  logic [WBS-1:0]   wb_busy_i,
  output logic             flush_wait_o,    // a flush step waits for a write-back release
  input  logic             flush_grant_i,   // a released entry is kept for it
  output logic             maint_keeper_o   // the flush step on offer is the one it is kept for
);

  `include "slc_assert.svh"

  // Cycles from the last init step to its set write, with margin
  localparam int unsigned DrainCycles = 8;
  localparam int unsigned DrainW = $clog2(DrainCycles + 1);

  localparam int unsigned PassLog2 = 12;
  localparam int unsigned ScheduleCycles = 3840;  // the schedule ends 256 cycles early
  localparam int unsigned PassW = 14;  // passes counted mod 16 x 2^10
  localparam int unsigned MaxScrubShift = 10;
  localparam int unsigned SetCountW = SET_W + 1;

  // Flush revisit list and the flush steps the sweep may have out at once
  localparam int unsigned RevisitDepth = 32;
  localparam int unsigned StepTokens = 10;
  localparam int unsigned RevisitCountW = $clog2(RevisitDepth + 1);
  localparam int unsigned StepCountW = $clog2(StepTokens + 1);
  localparam int unsigned TokenW = $clog2(RevisitDepth + StepTokens + 5);

  typedef enum logic [1:0] {
    INIT_WALK  = 2'd0,
    INIT_DRAIN = 2'd1,
    INIT_DONE  = 2'd2
  } init_state_e;

  // STEP CHANNEL
  // The channel register holds the step that the registered state selects. It is loaded every
  // cycle from the next state, so it always shows the step the state selects, and a step that
  // is not taken can still be replaced by a better one.
  logic      chan_valid_q;
  logic      chan_port_valid_q;  // copy that drives only the port
  maint_op_t chan_q;
  logic      chan_keeper_q;
  logic      chan_valid_d;
  maint_op_t chan_d;
  logic      chan_keeper_d;
  logic      chan_take;
  logic      init_step;
  logic      walk_step;
  logic      flush_step;
  logic      walk_commit;
  logic      flush_commit;

  assign chan_take    = chan_valid_q && maint_ready_i;
  assign init_step    = chan_take && chan_q.op == OP_INIT;
  assign walk_step    = chan_take && chan_q.op == OP_WALK;
  assign flush_step   = chan_take && chan_q.op == OP_FLUSH;
  assign walk_commit  = commit_i.valid && commit_i.op == OP_WALK;
  assign flush_commit = commit_i.valid && commit_i.op == OP_FLUSH;

  // INITIALIZATION
  init_state_e       state_q;
  init_state_e       state_d;
  logic [SET_W-1:0]  init_set_q;
  logic [SET_W-1:0]  init_set_d;
  logic [DrainW-1:0] drain_q;
  logic              init_done_q;
  logic              init_offer_d;
  logic              init_last;

  assign init_last = init_set_q == SET_W'(SETS - 1);

  always_comb begin
    state_d    = state_q;
    init_set_d = init_set_q;
    unique case (state_q)
      INIT_WALK: begin
        if (init_step) begin
          init_set_d = init_set_q + 1'b1;
          if (init_last) state_d = INIT_DRAIN;
        end
      end
      INIT_DRAIN: begin
        if (drain_q == DrainW'(1)) state_d = INIT_DONE;
      end
      default: begin
        state_d = INIT_DONE;
      end
    endcase
  end

  assign init_offer_d = state_d == INIT_WALK;

  // The drain count is loaded in every walk cycle, so the last step only moves the state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= INIT_WALK;
      init_set_q  <= '0;
      drain_q     <= '0;
      init_done_q <= 1'b0;
    end else begin
      state_q     <= state_d;
      init_set_q  <= init_set_d;
      drain_q     <= (state_q == INIT_WALK) ? DrainW'(DrainCycles) : drain_q - 1'b1;
      init_done_q <= state_d == INIT_DONE;
    end
  end

  assign init_done_o = init_done_q;

  // WALKER PASS TIMER
  // The timer stops when a pass runs late, and the next pass then starts as soon as the commit
  // of set 1023 has been counted.
  logic [PassLog2-1:0]  timer_q;
  logic                 late_q;
  logic                 late_pulse_q;
  logic [SetCountW-1:0] walk_issued_q;   // sets issued in this pass
  logic [SetCountW-1:0] walk_issued_d;
  logic [SetCountW-1:0] walk_done_q;     // sets committed in this pass
  logic [PassW-1:0]     pass_q;
  logic [PassW-1:0]     pass_d;
  logic                 pass_active_q;
  logic                 pass_active_d;
  logic                 pass_finished;
  logic                 pass_start;
  logic                 timer_end;

  assign pass_finished = walk_done_q == SetCountW'(SETS);
  assign timer_end     = timer_q == '1 && !late_q;
  assign pass_start    = init_done_q &&
                         (!pass_active_q || (pass_finished && (late_q || timer_end)));
  assign pass_d        = pass_q + PassW'(pass_start && pass_active_q);
  assign pass_active_d = pass_active_q || pass_start;

  always_comb begin
    walk_issued_d = walk_issued_q;
    if (pass_start) begin
      walk_issued_d = '0;
    end else if (pass_active_q && walk_step) begin
      walk_issued_d = walk_issued_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q       <= '0;
      late_q        <= 1'b0;
      late_pulse_q  <= 1'b0;
      walk_issued_q <= '0;
      walk_done_q   <= '0;
      pass_q        <= '0;
      pass_active_q <= 1'b0;
    end else begin
      late_pulse_q  <= 1'b0;
      pass_q        <= pass_d;
      walk_issued_q <= walk_issued_d;
      pass_active_q <= pass_active_d;

      if (pass_start) begin
        timer_q     <= '0;
        late_q      <= 1'b0;
        walk_done_q <= '0;
      end else if (pass_active_q) begin
        if (!late_q) timer_q <= timer_q + 1'b1;
        if (timer_end) begin
          late_q       <= 1'b1;
          late_pulse_q <= 1'b1;
        end
        if (walk_commit) walk_done_q <= walk_done_q + 1'b1;
      end
    end
  end

  assign walk_late_o = late_pulse_q;

  // WALKER URGENCY
  // The walker is behind when issued < 1024 t / 3840, that is when 15 issued < 4 t. The
  // product is kept as a running sum and the flag is registered, so no stage holds more than
  // one add.
  localparam int unsigned ScheduleW = PassLog2 + 2;

  logic [ScheduleW-1:0] issued_weight_q;  // 15 x sets issued
  logic                 urgent_q;
  logic                 urgent_d;

  assign urgent_d = late_q || issued_weight_q < {timer_q, 2'b00};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_weight_q <= '0;
      urgent_q        <= 1'b0;
    end else begin
      if (pass_start) begin
        issued_weight_q <= '0;
      end else if (walk_step) begin
        issued_weight_q <= issued_weight_q + ScheduleW'(ScheduleCycles * 4 / SETS);
      end
      urgent_q <= urgent_d;
    end
  end

  // SCRUB SELECTION
  // The way comes from the next pass number, so set 0 of a new pass already sees its own way.
  // The phase is the pass number itself.
  logic [3:0]       scrub_shift;
  logic [SET_W-1:0] scrub_mask_d;
  logic [WAY_W-1:0] scrub_way_d;
  logic [SET_W-1:0] walk_set_d;
  logic             walk_scrub_d;
  logic             walk_offer;
  logic             walk_offer_d;

  assign scrub_shift  = (walk_cfg_i.scrub_shift > 4'(MaxScrubShift)) ? 4'(MaxScrubShift) :
                                                                        walk_cfg_i.scrub_shift;
  assign scrub_mask_d = SET_W'((SetCountW'(1) << scrub_shift) - 1'b1);
  assign scrub_way_d  = WAY_W'(pass_d >> scrub_shift);
  assign walk_set_d   = walk_issued_d[SET_W-1:0];
  assign walk_scrub_d = walk_cfg_i.scrub_en &&
                        ((walk_set_d ^ pass_d[SET_W-1:0]) & scrub_mask_d) == '0;
  assign walk_offer   = pass_active_q && !walk_issued_q[SET_W];
  assign walk_offer_d = pass_active_d && !walk_issued_d[SET_W];

  // FLUSH COMMAND
  // The done flag is a toggle that follows the command's own, so a done of an earlier command
  // never ends a later one in the register block.
  flush_cmd_t flush_sel_q;
  logic       flush_busy_q;
  logic       flush_mark_q;
  logic       done_toggle_q;
  logic       flush_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_sel_q   <= '0;
      flush_busy_q  <= 1'b0;
      flush_mark_q  <= 1'b0;
      done_toggle_q <= 1'b0;
    end else begin
      flush_mark_q <= 1'b0;
      if (flush_i.start && !flush_busy_q) begin
        flush_sel_q       <= flush_i;
        flush_sel_q.start <= 1'b0;
        flush_busy_q      <= 1'b1;
        flush_mark_q      <= 1'b1;
      end else if (flush_done) begin
        flush_busy_q  <= 1'b0;
        done_toggle_q <= flush_sel_q.toggle;
      end
    end
  end

  assign flush_sel_o  = flush_sel_q;
  assign flush_mark_o = flush_mark_q;
  assign flush_done_o = done_toggle_q;

  // FLUSH SWEEP
  // Two offer registers hold the next flush steps in order. Revisits go ahead of the sweep
  // pointer, and the sweep pointer loads only while the flush holds fewer than StepTokens
  // sets in the list, the offer registers, the tag pipeline, the wait register and the push
  // register. Each of those pushes at most once more, as does each marked MSHR, so the list
  // never holds more than StepTokens - 2 + MSHRS sets.
  logic [SetCountW-1:0]       sweep_q;
  logic [1:0]                 offer_valid_q;
  logic [1:0]                 offer_valid_d;
  logic [1:0][SET_W-1:0]      offer_set_q;
  logic [1:0][SET_W-1:0]      offer_set_d;
  logic                       offer_head_q;  // register on the channel
  logic                       offer_head_d;
  logic                       offer_tail_q;  // register loaded next
  logic                       offer_tail_d;
  logic [SET_W-1:0]           offer_head_set;
  logic [StepCountW-1:0]      inflight_q;
  logic                       offer_load;
  logic                       offer_fill;
  logic                       offer_take;
  logic                       revisit_push;
  logic                       revisit_push_ready;
  logic                       revisit_valid;
  logic                       revisit_pop;
  logic [SET_W-1:0]           revisit_set;
  logic [RevisitCountW-1:0]   revisit_count;
  logic [TokenW-1:0]          tokens;
  logic                       sweep_room;
  logic                       sweep_load;

  // WRITE-BACK WAIT
  // A step that found no free write-back entry commits OUT_SKIP with again. The first such
  // step waits off the channel, and no other flush step is offered, until a released entry is
  // kept for it. It then goes again, marked as the owner of that entry. A step that finds no
  // entry while one already waits is revisited as before.
  logic             wait_q;
  logic             wait_d;
  logic             resume_q;
  logic             resume_d;
  logic [SET_W-1:0] wait_set_q;
  logic [SET_W-1:0] wait_set_d;
  logic             no_entry;
  logic             wait_start;
  logic             resume_step;

  assign no_entry    = flush_busy_q && flush_commit && (commit_i.outcome == OUT_SKIP) &&
                       commit_i.again;
  assign wait_start  = no_entry && !wait_q && !resume_q;
  assign resume_step = flush_step && chan_keeper_q;

  always_comb begin
    wait_d     = wait_q;
    wait_set_d = wait_set_q;
    resume_d   = resume_q;
    if (wait_start) begin
      wait_d     = 1'b1;
      wait_set_d = commit_i.set;
    end else if (flush_grant_i) begin
      wait_d = 1'b0;
    end
    if (flush_grant_i) begin
      resume_d = 1'b1;
    end else if (resume_step) begin
      resume_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q     <= 1'b0;
      resume_q   <= 1'b0;
      wait_set_q <= '0;
    end else begin
      wait_q     <= wait_d;
      resume_q   <= resume_d;
      wait_set_q <= wait_set_d;
    end
  end

  assign flush_wait_o = wait_q;

  // REVISIT PUSHES
  // Pushes are registered from the commit, because the mark of an installing MSHR shows on
  // mshr_marked_i only in the cycle after its install commits. Both kinds come from the one
  // commit record, so there is at most one push per cycle.
  logic              push_flush_q;
  logic              install_check_q;
  logic [SET_W-1:0]  push_set_q;
  logic [MSHR_W-1:0] install_mshr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_flush_q    <= 1'b0;
      install_check_q <= 1'b0;
      push_set_q      <= '0;
      install_mshr_q  <= '0;
    end else begin
      push_flush_q    <= flush_busy_q && flush_commit && commit_i.again && !wait_start;
      install_check_q <= flush_busy_q && commit_i.valid && commit_i.op == OP_INSTALL;
      push_set_q      <= commit_i.set;
      install_mshr_q  <= commit_i.mshr;
    end
  end

  assign revisit_push = push_flush_q || (install_check_q && mshr_marked_i[install_mshr_q]);

  // REVISIT LIST
  slc_wb_queue #(
    .T     (logic [SET_W-1:0]),
    .DEPTH (RevisitDepth),
    .EARLY (1'b1)
  ) u_revisit (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .push_valid_i (revisit_push),
    .push_ready_o (revisit_push_ready),
    .push_data_i  (push_set_q),
    .pop_valid_o  (revisit_valid),
    .pop_ready_i  (revisit_pop),
    .pop_data_o   (revisit_set),
    .count_o      (revisit_count)
  );

  // OFFER REGISTERS
  // A free register is loaded from registered state only, while the other one is taken, which
  // keeps one flush step per cycle.
  assign tokens      = TokenW'(revisit_count) + TokenW'(offer_valid_q[0]) +
                       TokenW'(offer_valid_q[1]) + TokenW'(inflight_q) +
                       TokenW'(wait_q || resume_q) + TokenW'(push_flush_q);
  assign sweep_room  = tokens < TokenW'(StepTokens);
  assign offer_load  = flush_busy_q && !flush_mark_q && !offer_valid_q[offer_tail_q];
  assign revisit_pop = offer_load && revisit_valid;
  assign sweep_load  = offer_load && !revisit_valid && !sweep_q[SET_W] && sweep_room;
  assign offer_fill  = revisit_pop || sweep_load;
  assign offer_take  = flush_step && !chan_keeper_q;
  assign offer_head_set = offer_set_q[offer_head_q];

  always_comb begin
    offer_valid_d = offer_valid_q;
    offer_set_d   = offer_set_q;
    offer_head_d  = offer_head_q;
    offer_tail_d  = offer_tail_q;
    if (offer_fill) begin
      offer_valid_d[offer_tail_q] = 1'b1;
      offer_set_d[offer_tail_q]   = revisit_pop ? revisit_set : sweep_q[SET_W-1:0];
      offer_tail_d                = !offer_tail_q;
    end
    if (offer_take) begin
      offer_valid_d[offer_head_q] = 1'b0;
      offer_head_d                = !offer_head_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q       <= SetCountW'(SETS);
      offer_valid_q <= '0;
      offer_set_q   <= '0;
      offer_head_q  <= 1'b0;
      offer_tail_q  <= 1'b0;
      inflight_q    <= '0;
    end else begin
      if (flush_mark_q) begin
        sweep_q <= '0;
      end else if (sweep_load) begin
        sweep_q <= sweep_q + 1'b1;
      end
      offer_valid_q <= offer_valid_d;
      offer_set_q   <= offer_set_d;
      offer_head_q  <= offer_head_d;
      offer_tail_q  <= offer_tail_d;
      inflight_q    <= inflight_q - StepCountW'(flush_commit) + StepCountW'(flush_step);
    end
  end

  // FLUSH COMPLETION
  // Write-back entries busy while the sweep or a marked MSHR is unfinished are tracked to their
  // B response. Allocations by this cycle's commit count too, because wb_busy_i shows them
  // only from the next cycle.
  logic [WBS-1:0] tracked_q;
  logic [WBS-1:0] wb_alloc;
  logic [WBS-1:0] wb_busy_now;
  logic           sweep_open;

  always_comb begin
    wb_alloc = '0;
    if (commit_i.valid && (commit_i.victim || commit_i.outcome == OUT_WR_AROUND)) begin
      wb_alloc[commit_i.wb] = 1'b1;
    end
  end

  assign wb_busy_now = wb_busy_i | wb_alloc;
  assign sweep_open  = flush_mark_q || !sweep_q[SET_W] || offer_valid_q != '0 || revisit_valid ||
                       inflight_q != '0 || mshr_marked_i != '0 || wait_q || resume_q ||
                       revisit_push;
  assign flush_done  = flush_busy_q && !sweep_open && (tracked_q & wb_busy_i) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q <= '0;
    end else if (flush_busy_q && sweep_open) begin
      tracked_q <= wb_busy_now;
    end else begin
      tracked_q <= tracked_q & wb_busy_now;
    end
  end

  // STEP SELECTION
  // An urgent walk step goes ahead of a flush step, and an offered flush step that is not yet
  // taken is withdrawn for it. The flush step stays in its offer register and comes back
  // unchanged, because the tag pipeline keeps nothing of an offer it has not taken.
  logic flush_offer_d;
  logic walk_first;
  logic walk_first_d;
  logic flush_select_d;
  logic walk_select_d;

  assign flush_offer_d  = resume_d || (offer_valid_d[offer_head_d] && !wait_d);
  assign walk_first     = walk_offer && urgent_q;
  assign walk_first_d   = walk_offer_d && urgent_d;
  assign flush_select_d = !init_offer_d && flush_offer_d && !walk_first_d;
  assign walk_select_d  = !init_offer_d && walk_offer_d && !(flush_offer_d && !walk_first_d);

  // The urgency goes out in every cycle, with any step or none, because the walk step waiting
  // in the tag pipeline's landing may have no walk step behind it (the last set of a pass) and
  // must still learn that the walker has fallen behind.
  always_comb begin
    chan_valid_d  = init_offer_d || flush_select_d || walk_select_d;
    chan_keeper_d = resume_d && flush_select_d;
    chan_d        = '{op: OP_INIT, set: init_set_d, urgent: urgent_d, default: '0};
    if (flush_select_d) begin
      chan_d.op  = OP_FLUSH;
      chan_d.set = resume_d ? wait_set_d : offer_set_d[offer_head_d];
    end else if (walk_select_d) begin
      chan_d.op        = OP_WALK;
      chan_d.set       = walk_set_d;
      chan_d.scrub     = walk_scrub_d;
      chan_d.scrub_way = scrub_way_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_q        <= '0;
      chan_keeper_q <= 1'b0;
    end else begin
      chan_q        <= chan_d;
      chan_keeper_q <= chan_keeper_d;
    end
  end

  // The valid bit has one flop for the loads inside this unit and a copy that drives only the
  // port. Both are kept, or synthesis would merge the port copy back into the other.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_valid_q <= 1'b0;
    end else begin
      chan_valid_q <= chan_valid_d;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_port_valid_q <= 1'b0;
    end else begin
      chan_port_valid_q <= chan_valid_d;
    end
  end

  assign maint_valid_o  = chan_port_valid_q;
  assign maint_o        = chan_q;
  assign maint_keeper_o = chan_keeper_q;

  // ASSERTIONS
  // A walk step on schedule gives way to a flush step, and a flush step to an urgent walk step.
  // The urgency is left out of a waiting flush step, because it follows the walker.
  // verilog_format: off
  `SLC_ASSERT(port_copy_a, chan_port_valid_q == chan_valid_q)
  `SLC_ASSERT(init_stable_a, maint_valid_o && !maint_ready_i && maint_o.op == OP_INIT |=>
                             maint_valid_o && $stable(maint_o))
  `SLC_ASSERT(flush_stable_a, maint_valid_o && !maint_ready_i && maint_o.op == OP_FLUSH |=>
                              (maint_valid_o &&
                               ($stable({maint_o.op, maint_o.set, maint_o.scrub, maint_o.scrub_way}) ||
                                (maint_o.op == OP_WALK && maint_o.urgent))) ||
                              wait_q)
  `SLC_ASSERT(offer_kept_a, offer_valid_q[offer_head_q] && !offer_take |=>
                            $stable(offer_head_q) && offer_valid_q[offer_head_q] &&
                            $stable(offer_head_set))
  `SLC_ASSERT(offer_in_order_a, !offer_valid_q[offer_head_q] |-> offer_valid_q == '0)
  `SLC_ASSERT(offer_taken_valid_a, offer_take |-> offer_valid_q[offer_head_q] &&
                                   maint_o.set == offer_head_set)
  `SLC_ASSERT(grant_while_waiting_a, flush_grant_i |-> wait_q && !resume_q)
  `SLC_ASSERT(no_flush_step_while_waiting_a, flush_step |-> !wait_q)
  `SLC_ASSERT(keeper_is_resume_a, maint_keeper_o |-> resume_q && maint_o.op == OP_FLUSH)
  `SLC_ASSERT(resume_same_set_a, resume_step |-> maint_o.set == wait_set_q)
  `SLC_ASSERT(urgent_walk_first_a, walk_first && state_q != INIT_WALK |->
                                   maint_valid_o && maint_o.op == OP_WALK)
  `SLC_ASSERT(no_start_while_busy_a, flush_i.start |-> !flush_busy_q)
  `SLC_ASSERT(revisit_room_a, revisit_push |-> revisit_push_ready)
  `SLC_ASSERT(step_tokens_a, tokens <= TokenW'(StepTokens + MSHRS))
  `SLC_ASSERT(flush_commit_owned_a, flush_commit |-> inflight_q != '0)
  `SLC_ASSERT(walk_commit_in_pass_a, walk_commit |-> walk_done_q < walk_issued_q)
  `SLC_ASSERT(walk_in_order_a, walk_step |-> maint_o.set == walk_issued_q[SET_W-1:0])
  `SLC_ASSERT(tracked_busy_a, (tracked_q & ~$past(wb_busy_now)) == '0)
  `SLC_COVER(walk_late_c, walk_late_o)
  `SLC_COVER(flush_revisit_c, revisit_push && !push_flush_q)
  `SLC_COVER(revisit_full_c, revisit_count == RevisitCountW'(RevisitDepth))
  `SLC_COVER(flush_withdrawn_c, maint_valid_o && !maint_ready_i && maint_o.op == OP_FLUSH ##1
                                maint_o.op == OP_WALK)
  `SLC_COVER(walk_ahead_of_flush_c, maint_o.op == OP_WALK && walk_step && offer_valid_q != '0)
  `SLC_COVER(flush_wb_wait_c, wait_start)
  `SLC_COVER(flush_resume_c, resume_step)
  `SLC_COVER(offer_load_while_taken_c, offer_load && offer_take)
  `SLC_COVER(offer_both_full_c, offer_valid_q == '1)
  `SLC_COVER(flush_no_entry_while_waiting_c, no_entry && (wait_q || resume_q))
  `SLC_COVER(flush_tracked_wait_c, flush_busy_q && !sweep_open && (tracked_q & wb_busy_i) != '0)
  // verilog_format: on

endmodule
