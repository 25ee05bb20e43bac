// Slice maintenance: reset initialization, the decay walker and the flush engine.
module slc_maint
  import slc_pkg::*;
(
  input  logic             clk_i,
  input  logic             rst_ni,
  output logic             maint_valid_o,
  input  logic             maint_ready_i,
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
  output logic             flush_busy_o,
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

  // Flush revisit list and the steps allowed in flight
  localparam int unsigned RevisitDepth = 32;
  localparam int unsigned StepLimit = 8;
  localparam int unsigned RevisitCountW = $clog2(RevisitDepth + 1);
  localparam int unsigned StepCountW = $clog2(StepLimit + 1);

  typedef enum logic [1:0] {
    INIT_WALK  = 2'd0,
    INIT_DRAIN = 2'd1,
    INIT_DONE  = 2'd2
  } init_state_e;

  // INITIALIZATION
  init_state_e       state_q;
  logic [SET_W-1:0]  init_set_q;
  logic [DrainW-1:0] drain_q;
  logic              init_offer;
  logic              init_step;
  (* keep *)
  logic [SET_W-1:0]  init_set_next;
  (* keep *)
  logic              init_last;

  assign init_offer    = state_q == INIT_WALK;
  assign init_step     = init_offer && maint_ready_i;
  assign init_set_next = init_set_q + 1'b1;
  assign init_last     = init_set_q == SET_W'(SETS - 1);

  // The drain count is loaded in every walk cycle, so the last step only moves the state.

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= INIT_WALK;
      init_set_q <= '0;
      drain_q    <= '0;
    end else begin
      case (state_q)
        INIT_WALK: begin
          drain_q <= DrainW'(DrainCycles);
          if (init_step) begin
            init_set_q <= init_set_next;
            if (init_last) state_q <= INIT_DRAIN;
          end
        end
        INIT_DRAIN: begin
          drain_q <= drain_q - 1'b1;
          if (drain_q == DrainW'(1)) state_q <= INIT_DONE;
        end
        default: begin
          state_q <= INIT_DONE;
        end
      endcase
    end
  end

  assign init_done_o = state_q == INIT_DONE;

  // STEP HANDSHAKES
  // The step on the channel is decoded from registered state and the commit record. Note that
  // maint_ready_i comes late in the cycle from the tag pipeline's block, so it only gates the
  // decode and selects values built without it. Those are kept as wires, to stop synthesis from
  // folding maint_ready_i into their logic.
  logic walk_offer;
  logic flush_offer;
  logic walk_first;
  (* keep *)
  logic walk_select;
  (* keep *)
  logic flush_select;
  logic walk_step;
  logic flush_step;
  logic walk_commit;
  logic flush_commit;

  assign walk_step    = walk_select && maint_ready_i;
  assign flush_step   = flush_select && maint_ready_i;
  assign walk_commit  = commit_i.valid && commit_i.op == OP_WALK;
  assign flush_commit = commit_i.valid && commit_i.op == OP_FLUSH;

  // WALKER PASS TIMER
  // The timer stops when a pass runs late, and the next pass then starts as soon as the commit
  // of set 1023 has been counted.
  logic [PassLog2-1:0]  timer_q;
  logic                 late_q;
  logic                 late_pulse_q;
  logic [SetCountW-1:0] walk_issued_q;   // sets issued in this pass
  logic [SetCountW-1:0] walk_done_q;     // sets committed in this pass
  logic [PassW-1:0]     pass_q;
  logic [PassW-1:0]     pass_d;
  logic                 pass_active_q;
  logic                 pass_finished;
  logic                 pass_start;
  logic                 timer_end;
  (* keep *)
  logic [SetCountW-1:0] walk_issued_next;

  assign pass_finished = walk_done_q == SetCountW'(SETS);
  assign timer_end     = timer_q == '1 && !late_q;
  assign pass_start    = init_done_o &&
                         (!pass_active_q || (pass_finished && (late_q || timer_end)));
  assign pass_d        = pass_q + PassW'(pass_start && pass_active_q);
  assign walk_issued_next = walk_issued_q + 1'b1;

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
      late_pulse_q <= 1'b0;
      pass_q       <= pass_d;

      if (pass_start) begin
        timer_q       <= '0;
        late_q        <= 1'b0;
        walk_issued_q <= '0;
        walk_done_q   <= '0;
        pass_active_q <= 1'b1;
      end else if (pass_active_q) begin
        if (!late_q) timer_q <= timer_q + 1'b1;
        if (timer_end) begin
          late_q       <= 1'b1;
          late_pulse_q <= 1'b1;
        end
        if (walk_step) walk_issued_q <= walk_issued_next;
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
  (* keep *)
  logic [ScheduleW-1:0] issued_weight_next;

  assign issued_weight_next = issued_weight_q + ScheduleW'(ScheduleCycles * 4 / SETS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issued_weight_q <= '0;
      urgent_q        <= 1'b0;
    end else begin
      if (pass_start) begin
        issued_weight_q <= '0;
      end else if (walk_step) begin
        issued_weight_q <= issued_weight_next;
      end
      urgent_q <= late_q || issued_weight_q < {timer_q, 2'b00};
    end
  end

  // SCRUB SELECTION
  // The way is loaded from the next pass number, so set 0 of a new pass already sees its own
  // way. The phase is the pass number itself.
  logic [3:0]       scrub_shift;
  logic [SET_W-1:0] scrub_mask_q;
  logic [WAY_W-1:0] scrub_way_q;
  logic             scrub_en_q;

  assign scrub_shift = (walk_cfg_i.scrub_shift > 4'(MaxScrubShift)) ? 4'(MaxScrubShift) :
                                                                       walk_cfg_i.scrub_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_mask_q  <= '0;
      scrub_way_q   <= '0;
      scrub_en_q    <= 1'b0;
    end else begin
      scrub_mask_q  <= SET_W'((SetCountW'(1) << scrub_shift) - 1'b1);
      scrub_way_q   <= WAY_W'(pass_d >> scrub_shift);
      scrub_en_q    <= walk_cfg_i.scrub_en;
    end
  end

  logic [SET_W-1:0] walk_set;
  logic             walk_scrub;

  assign walk_set   = walk_issued_q[SET_W-1:0];
  assign walk_scrub = scrub_en_q && ((walk_set ^ pass_q[SET_W-1:0]) & scrub_mask_q) == '0;
  assign walk_offer = pass_active_q && !walk_issued_q[SET_W];

  // FLUSH COMMAND
  flush_cmd_t flush_sel_q;
  logic       flush_busy_q;
  logic       flush_mark_q;
  logic       flush_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_sel_q  <= '0;
      flush_busy_q <= 1'b0;
      flush_mark_q <= 1'b0;
    end else begin
      flush_mark_q <= 1'b0;
      if (flush_i.start && !flush_busy_q) begin
        flush_sel_q       <= flush_i;
        flush_sel_q.start <= 1'b0;
        flush_busy_q      <= 1'b1;
        flush_mark_q      <= 1'b1;
      end else if (flush_done) begin
        flush_busy_q <= 1'b0;
      end
    end
  end

  assign flush_sel_o  = flush_sel_q;
  assign flush_mark_o = flush_mark_q;
  assign flush_busy_o = flush_busy_q;

  // FLUSH SWEEP
  // Two offer registers hold the next flush steps in order. Revisits go ahead of the sweep
  // pointer, and the sweep pointer only loads while few revisits can still come back, so the
  // list never overflows (every marked MSHR pushes once, every step in flight at most once).
  logic [SetCountW-1:0]       sweep_q;
  logic [1:0]                 offer_valid_q;
  logic [1:0][SET_W-1:0]      offer_set_q;
  logic                       offer_head_q;  // register on the channel
  logic                       offer_tail_q;  // register loaded next
  logic [SET_W-1:0]           offer_head_set;
  logic [StepCountW-1:0]      inflight_q;
  (* keep *)
  logic [StepCountW-1:0]      inflight_hold;
  (* keep *)
  logic [StepCountW-1:0]      inflight_step;
  logic                       offer_load;
  logic                       offer_take;
  logic                       revisit_push;
  logic                       revisit_push_ready;
  logic [SET_W-1:0]           revisit_push_set;
  logic                       revisit_valid;
  logic                       revisit_pop;
  logic [SET_W-1:0]           revisit_set;
  logic [RevisitCountW-1:0]   revisit_count;
  logic                       sweep_room;
  logic                       sweep_load;

  // WRITE-BACK WAIT
  // A step that found no free write-back entry commits OUT_SKIP with again. The first such
  // step waits off the channel, and no other flush step is offered, until a released entry is
  // kept for it. It then goes again, marked as the owner of that entry. A step that finds no
  // entry while one already waits is revisited as before.
  logic             wait_q;
  logic             resume_q;
  logic [SET_W-1:0] wait_set_q;
  logic             no_entry;
  logic             wait_start;
  logic             resume_step;

  assign no_entry    = flush_busy_q && flush_commit && (commit_i.outcome == OUT_SKIP) &&
                       commit_i.again;
  assign wait_start  = no_entry && !wait_q && !resume_q;
  assign resume_step = flush_step && resume_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q     <= 1'b0;
      resume_q   <= 1'b0;
      wait_set_q <= '0;
    end else begin
      if (wait_start) begin
        wait_q     <= 1'b1;
        wait_set_q <= commit_i.set;
      end else if (flush_grant_i) begin
        wait_q <= 1'b0;
      end
      if (flush_grant_i) begin
        resume_q <= 1'b1;
      end else if (resume_step) begin
        resume_q <= 1'b0;
      end
    end
  end

  assign flush_wait_o = wait_q;

  assign revisit_push     = flush_busy_q &&
                            ((flush_commit && commit_i.again && !wait_start) ||
                             (commit_i.valid && commit_i.op == OP_INSTALL &&
                              mshr_marked_i[commit_i.mshr]));
  assign revisit_push_set = commit_i.set;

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
    .push_data_i  (revisit_push_set),
    .pop_valid_o  (revisit_valid),
    .pop_ready_i  (revisit_pop),
    .pop_data_o   (revisit_set),
    .count_o      (revisit_count)
  );

  // The next step is chosen from registered state only, so maint_ready_i just clears the
  // register on the channel and moves the head pointer. A free register is loaded while the
  // other one is taken, which keeps one flush step per cycle.
  assign offer_load  = flush_busy_q && !flush_mark_q && !offer_valid_q[offer_tail_q];
  assign sweep_room  = (RevisitCountW + 1)'(revisit_count) + (RevisitCountW + 1)'(inflight_q) <
                       (RevisitCountW + 1)'(StepLimit - 1);
  assign revisit_pop = offer_load && revisit_valid;
  assign sweep_load  = offer_load && !revisit_valid && !sweep_q[SET_W] && sweep_room;
  assign offer_take  = flush_step && !resume_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q      <= SetCountW'(SETS);
      offer_set_q  <= '0;
      offer_tail_q <= 1'b0;
    end else begin
      if (flush_mark_q) begin
        sweep_q <= '0;
      end else if (sweep_load) begin
        sweep_q <= sweep_q + 1'b1;
      end

      if (revisit_pop || sweep_load) begin
        offer_set_q[offer_tail_q] <= revisit_pop ? revisit_set : sweep_q[SET_W-1:0];
        offer_tail_q              <= !offer_tail_q;
      end
    end
  end

  // Steps taken
  assign inflight_hold = inflight_q - StepCountW'(flush_commit);
  assign inflight_step = inflight_hold + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= '0;
      offer_head_q  <= 1'b0;
      inflight_q    <= '0;
    end else begin
      for (int index = 0; index < 2; index++) begin
        if ((revisit_pop || sweep_load) && offer_tail_q == 1'(index)) begin
          offer_valid_q[index] <= 1'b1;
        end else if (offer_take && offer_head_q == 1'(index)) begin
          offer_valid_q[index] <= 1'b0;
        end
      end
      if (offer_take) offer_head_q <= !offer_head_q;
      inflight_q <= flush_step ? inflight_step : inflight_hold;
    end
  end

  assign offer_head_set = offer_set_q[offer_head_q];
  assign flush_offer    = resume_q || (offer_valid_q[offer_head_q] && !wait_q && !wait_start);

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
                       inflight_q != '0 || mshr_marked_i != '0 || wait_q || resume_q;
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
  assign walk_first   = walk_offer && urgent_q;
  assign flush_select = !init_offer && flush_offer && !walk_first;
  assign walk_select  = !init_offer && walk_offer && !(flush_offer && !walk_first);

  always_comb begin
    maint_valid_o = init_offer || flush_select || walk_select;
    maint_o       = '{op: OP_INIT, set: init_set_q, default: '0};
    if (flush_select) begin
      maint_o.op  = OP_FLUSH;
      maint_o.set = resume_q ? wait_set_q : offer_head_set;
    end else if (walk_select) begin
      maint_o.op        = OP_WALK;
      maint_o.set       = walk_set;
      maint_o.urgent    = urgent_q;
      maint_o.scrub     = walk_scrub;
      maint_o.scrub_way = scrub_way_q;
    end
  end

  assign maint_keeper_o = resume_q && flush_select;

  // ASSERTIONS
  // A walk step on schedule gives way to a flush step, and a flush step to an urgent walk step.
  // verilog_format: off
  `SLC_ASSERT(init_stable_a, maint_valid_o && !maint_ready_i && maint_o.op == OP_INIT |=>
                             maint_valid_o && $stable(maint_o))
  `SLC_ASSERT(flush_stable_a, maint_valid_o && !maint_ready_i && maint_o.op == OP_FLUSH |=>
                              (maint_valid_o &&
                               ($stable(maint_o) || (maint_o.op == OP_WALK && maint_o.urgent))) ||
                              wait_q || wait_start)
  `SLC_ASSERT(offer_kept_a, offer_valid_q[offer_head_q] && !offer_take |=>
                            $stable(offer_head_q) && offer_valid_q[offer_head_q] &&
                            $stable(offer_head_set))
  `SLC_ASSERT(offer_in_order_a, !offer_valid_q[offer_head_q] |-> offer_valid_q == '0)
  `SLC_ASSERT(offer_taken_valid_a, offer_take |-> offer_valid_q[offer_head_q])
  `SLC_ASSERT(grant_while_waiting_a, flush_grant_i |-> wait_q && !resume_q)
  `SLC_ASSERT(no_flush_step_while_waiting_a, flush_step |-> !wait_q)
  `SLC_ASSERT(resume_same_set_a, resume_step |-> maint_o.set == wait_set_q)
  `SLC_ASSERT(urgent_walk_first_a, walk_first && state_q != INIT_WALK |->
                                   maint_valid_o && maint_o.op == OP_WALK)
  `SLC_ASSERT(no_start_while_busy_a, flush_i.start |-> !flush_busy_q)
  `SLC_ASSERT(revisit_room_a, revisit_push |-> revisit_push_ready)
  `SLC_ASSERT(inflight_limit_a, inflight_q <= StepCountW'(StepLimit))
  `SLC_ASSERT(flush_commit_owned_a, flush_commit |-> inflight_q != '0)
  `SLC_ASSERT(walk_commit_in_pass_a, walk_commit |-> walk_done_q < walk_issued_q)
  `SLC_ASSERT(walk_in_order_a, walk_step |-> maint_o.set == walk_issued_q[SET_W-1:0])
  `SLC_ASSERT(tracked_busy_a, (tracked_q & ~$past(wb_busy_now)) == '0)
  `SLC_COVER(walk_late_c, walk_late_o)
  `SLC_COVER(flush_revisit_c, revisit_push && !flush_commit)
  `SLC_COVER(flush_withdrawn_c, maint_valid_o && !maint_ready_i && maint_o.op == OP_FLUSH ##1
                                maint_o.op == OP_WALK)
  `SLC_COVER(walk_ahead_of_flush_c, flush_offer && walk_step)
  `SLC_COVER(flush_wb_wait_c, wait_start)
  `SLC_COVER(flush_resume_c, resume_step)
  `SLC_COVER(offer_load_while_taken_c, offer_load && offer_take)
  `SLC_COVER(offer_both_full_c, offer_valid_q == '1)
  `SLC_COVER(flush_no_entry_while_waiting_c, no_entry && (wait_q || resume_q))
  `SLC_COVER(flush_tracked_wait_c, flush_busy_q && !sweep_open && (tracked_q & wb_busy_i) != '0)
  // verilog_format: on

endmodule
