// Write-back entries of one slice: dirty victims and write-arounds on their way to memory.
module slc_wb
  import slc_pkg::*;
#(
  parameter int unsigned SLICE_BITS = 3
) (
  input  logic            clk_i,
  input  logic            rst_ni,        // slice reset, ahead of this unit's leaf

  // LOOKUP AT T1, ANSWER AT T2
  // verilator lint_off UNUSEDSIGNAL
  input  line_addr_t      lookup_line_i,  // the bits below the slice hash are not compared
  // verilator lint_on UNUSEDSIGNAL
  output wb_cam_t         cam_o,

  // COMMIT
  // verilator lint_off UNUSEDSIGNAL
  input  commit_t         commit_i,      // fields for other units pass by
  // verilator lint_on UNUSEDSIGNAL
  output logic [WBS-1:0]  freed_o,

  // LINE DATA FROM THE DATA ARRAY QUEUE
  input  logic            wr_valid_i,
  output logic            wr_ready_o,
  input  logic [WB_W-1:0] wr_wb_i,
  input  logic            wr_beat_i,
  input  beat_t           wr_i,

  // FORWARDED READ BEATS
  output logic            rsp_valid_o,
  input  logic            rsp_ready_i,
  output rd_rsp_t         rsp_o,

  // MEMORY
  output logic            wb_valid_o,
  input  logic            wb_ready_i,
  output wb_beat_t        wb_o,
  input  logic            wb_ack_valid_i,
  input  wb_ack_t         wb_ack_i,

  output err_evt_t        err_evt_o,
  output logic [WBS-1:0]  wb_busy_o     // allocated, B response not yet received
);

  `include "slc_assert.svh"

  localparam int unsigned FwdDepth = 8;
  // Forwarding is offered only while the queue has room for every read that can sit between
  // the T1 lookup and the commit, so a committed forward never finds the queue full.
  localparam int unsigned FwdSlack = 6;
  localparam int unsigned FwdCountW = $clog2(FwdDepth + 1);
  // The release goes out seven cycles after the B response at the earliest, two more than this
  // delay, so a forward decided on an older lookup still finds the line buffer intact.
  localparam int unsigned AckDrain = 5;
  // Every line held here maps to this slice, so its low SLICE_BITS follow from the rest through
  // the slice hash. The CAM keeps and compares only the bits above them.
  localparam int unsigned KeyW = LA_W - SLICE_BITS;

  typedef struct packed {
    logic [WB_W-1:0]      wb;
    logic [BEATS-1:0]     beat_mask;
    logic                 crit_beat;
    logic [PORT_W-1:0]    port;
    logic [RB_SLOT_W-1:0] slot;
    logic                 excl;
  } forward_t;

  typedef struct packed {
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [BEAT_STRB_W-1:0]    strb;
    logic [BEAT_W-1:0]         data;
  } buf_word_t;

  // RESET LEAF
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(rst_n)
  );

  // ENTRY STATE
  logic       [WBS-1:0]                valid_q;
  logic       [WBS-1:0]                around_q;    // write-around with strobes
  logic       [WBS-1:0][BEATS-1:0]     got_q;
  logic       [WBS-1:0]                sent_q;
  logic       [WBS-1:0]                busy_q;      // B response not yet received
  logic       [WBS-1:0]                drained_q;
  logic       [WBS-1:0][1:0]           forwards_q;  // forwards committed, per generation
  logic       [WBS-1:0]                freed_q;
  logic       [WBS-1:0][KeyW-1:0]      line_q;

  assign wb_busy_o = busy_q;

  // COMMIT DECODE
  logic       commit_victim;
  logic       commit_around;
  logic       commit_alloc;
  logic       commit_forward;
  line_addr_t commit_line;

  assign commit_victim  = commit_i.valid && commit_i.victim;
  assign commit_around  = commit_i.valid && commit_i.outcome == OUT_WR_AROUND;
  assign commit_alloc   = commit_victim || commit_around;
  assign commit_forward = commit_i.valid && commit_i.outcome == OUT_RD_FORWARD;
  assign commit_line    = commit_around ? commit_i.line : commit_i.victim_line;

  // CAM
  // The answer is registered and read in the next cycle. An entry released now is left out,
  // because the tag pipeline marks a hit as freed only on a release it sees while the op is in
  // T2-T4. A commit of this cycle is not seen, which is safe because the tag pipeline never
  // looks up an op of the set that it commits in the same cycle.
  logic                 forward_room;
  logic [FwdCountW-1:0] forward_count;
  logic [WBS-1:0]       line_match;
  logic [WBS-1:0]       full_line;
  wb_cam_t              answer;
  wb_cam_t              cam_q;

  assign forward_room = 32'(forward_count) + FwdSlack <= FwdDepth;

  always_comb begin
    answer = '0;
    for (int unsigned entry = 0; entry < WBS; entry++) begin
      line_match[entry] = valid_q[entry] && !freed_q[entry] &&
                          line_q[entry] == lookup_line_i[LA_W-1:SLICE_BITS];
      full_line[entry]  = !around_q[entry] && (&got_q[entry]) && busy_q[entry];
      if (line_match[entry]) answer.index = WB_W'(entry);
    end
    answer.hit       = |line_match;
    answer.full_line = |(line_match & full_line) && forward_room;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      cam_q <= '0;
    end else begin
      cam_q <= answer;
    end
  end

  assign cam_o = cam_q;

  // SEND ORDER
  logic             send_push;
  logic             send_valid;
  logic             send_pop;
  logic [WB_W-1:0]  send_entry;
  logic [WB_W:0]    send_count;
  logic             send_push_ready;
  logic [BEATS-1:0] wr_onehot;

  assign wr_ready_o = 1'b1;
  assign wr_onehot  = BEATS'(1) << wr_beat_i;
  assign send_push  = wr_valid_i && (&(got_q[wr_wb_i] | wr_onehot));

  slc_wb_queue #(
    .T    (logic [WB_W-1:0]),
    .DEPTH(WBS),
    .EARLY(1'b1)
  ) u_send_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .push_valid_i(send_push),
    .push_ready_o(send_push_ready),
    .push_data_i (wr_wb_i),
    .pop_valid_o (send_valid),
    .pop_ready_i (send_pop),
    .pop_data_o  (send_entry),
    .count_o     (send_count)
  );

  // FORWARD QUEUE
  forward_t forward_in;
  forward_t forward_head;
  logic     forward_valid;
  logic     forward_pop;
  logic     forward_push_ready;

  assign forward_in = '{
      wb: commit_i.wb,
      beat_mask: commit_i.beat_mask,
      crit_beat: commit_i.crit_beat,
      port: commit_i.port,
      slot: commit_i.rb_slot,
      excl: commit_i.excl
    };

  slc_wb_queue #(
    .T    (forward_t),
    .DEPTH(FwdDepth)
  ) u_forward_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_n),
    .push_valid_i(commit_forward),
    .push_ready_o(forward_push_ready),
    .push_data_i (forward_in),
    .pop_valid_o (forward_valid),
    .pop_ready_i (forward_pop),
    .pop_data_o  (forward_head),
    .count_o     (forward_count)
  );

  // SEND SOURCE
  // The line buffer address comes from registers only, so wb_ready_i never reaches it. A send
  // beat is therefore read before the output register is known to have room. A word that
  // arrives at a full register is dropped, and so is the beat read in that same cycle, which
  // would land out of order. Reading starts again at the dropped beat, from the retry register
  // when its entry has already left the send queue.
  logic            retry_valid_q;
  logic [WB_W-1:0] retry_entry_q;
  logic            retry_beat_q;
  logic            send_beat_q;
  logic            send_ready;
  logic [WB_W-1:0] send_read_entry;
  logic            send_read_beat;
  logic            out_valid_q;
  logic            out_free;
  logic            stall_q;          // output register held in the previous cycle
  logic            land_valid_q;     // send beat read in the previous cycle
  logic            land_retry_q;     // from the retry register
  logic            discard_q;        // read behind a dropped beat
  logic [WB_W-1:0] land_entry_q;
  logic            land_beat_q;
  logic            arrive;
  logic            land;
  logic            drop;
  logic            drop_at_head;
  logic            send_gate;

  assign send_ready      = retry_valid_q || send_valid;
  assign send_read_entry = retry_valid_q ? retry_entry_q : send_entry;
  assign send_read_beat  = retry_valid_q ? retry_beat_q : send_beat_q;

  assign arrive   = land_valid_q && !discard_q;
  assign out_free = !out_valid_q || wb_ready_i;
  assign land     = arrive && out_free;
  assign drop     = arrive && !out_free;

  // Nothing is read behind a beat that meets an output register held in the previous cycle,
  // because that beat is likely dropped and the read would be wasted on the port.
  assign send_gate = !(stall_q && arrive);

  // FORWARD SOURCE
  // The forwarded beat goes out straight from the RAM word, so a beat the response queues
  // do not take is read again before the next one.
  logic                 shown_q;           // RAM word holds the held beat
  logic                 held_q;            // beat read but not yet taken
  logic [WB_W-1:0]      held_entry_q;
  logic                 held_beat_q;
  logic                 held_last_q;
  logic [PORT_W-1:0]    held_port_q;
  logic [RB_SLOT_W-1:0] held_slot_q;
  logic                 held_excl_q;
  logic                 forward_second_q;
  logic                 forward_first;
  logic                 forward_beat;
  logic                 forward_last;
  logic                 taken;
  logic                 forward_again;
  logic                 forward_next;

  assign forward_first = forward_head.beat_mask[forward_head.crit_beat] ? forward_head.crit_beat :
                                                                          !forward_head.crit_beat;
  assign forward_beat  = forward_second_q ? !forward_first : forward_first;
  assign forward_last  = forward_second_q || !(&forward_head.beat_mask);

  assign taken         = shown_q && rsp_ready_i;
  assign forward_again = held_q && !taken;
  assign forward_next  = forward_valid && (!held_q || taken);

  // READ PORT
  // Sends and forwards alternate when both are waiting.
  logic            prefer_forward_q;
  logic            send_want;
  logic            forward_want;
  logic            send_go;
  logic            forward_go;
  logic [WB_W-1:0] read_entry;
  logic            read_beat;
  buf_word_t       ram_word;

  assign send_want    = send_ready && send_gate;
  assign forward_want = forward_again || forward_next;

  always_comb begin
    if (send_want && forward_want) begin
      forward_go = prefer_forward_q;
      send_go    = !prefer_forward_q;
    end else begin
      send_go    = send_want;
      forward_go = forward_want;
    end
  end

  always_comb begin
    if (send_go) begin
      read_entry = send_read_entry;
      read_beat  = send_read_beat;
    end else if (forward_again) begin
      read_entry = held_entry_q;
      read_beat  = held_beat_q;
    end else begin
      read_entry = forward_head.wb;
      read_beat  = forward_beat;
    end
  end

  assign send_pop    = send_go && !retry_valid_q && send_beat_q;
  assign forward_pop = forward_go && !forward_again && forward_last;

  // A dropped beat 0 of the send queue head stays there unless its beat 1 is read now
  assign drop_at_head = drop && !land_retry_q && !land_beat_q && !send_pop;

  slc_ram_1r1w #(
    .WIDTH($bits(buf_word_t)),
    .DEPTH(WBS * BEATS)
  ) u_ram (
    .clk_i  (clk_i),
    .we_i   (wr_valid_i),
    .waddr_i({wr_wb_i, wr_beat_i}),
    .wdata_i({wr_i.poison, wr_i.strb, wr_i.data}),
    .re_i   (send_go || forward_go),
    .raddr_i({read_entry, read_beat}),
    .rdata_o(ram_word)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      prefer_forward_q <= 1'b0;
      land_valid_q     <= 1'b0;
      land_retry_q     <= 1'b0;
      discard_q        <= 1'b0;
      retry_valid_q    <= 1'b0;
      retry_beat_q     <= 1'b0;
      send_beat_q      <= 1'b0;
      shown_q          <= 1'b0;
      held_q           <= 1'b0;
      forward_second_q <= 1'b0;
    end else begin
      if (send_go || forward_go) prefer_forward_q <= send_go;
      land_valid_q <= send_go;
      land_retry_q <= retry_valid_q;
      discard_q    <= drop && send_go;

      if (drop && !drop_at_head) begin
        retry_valid_q <= 1'b1;
        retry_beat_q  <= land_beat_q;
      end else if (send_go && retry_valid_q) begin
        retry_valid_q <= !retry_beat_q;
        retry_beat_q  <= 1'b1;
      end
      if (drop) begin
        send_beat_q <= 1'b0;
      end else if (send_go && !retry_valid_q) begin
        send_beat_q <= !send_beat_q;
      end

      shown_q <= forward_go;
      if (forward_go) begin
        held_q <= 1'b1;
      end else if (taken) begin
        held_q <= 1'b0;
      end
      if (forward_go && !forward_again) forward_second_q <= !forward_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_go) begin
      land_entry_q <= send_read_entry;
      land_beat_q  <= send_read_beat;
    end
    if (drop && !drop_at_head) begin
      retry_entry_q <= land_entry_q;
    end
    if (forward_go && !forward_again) begin
      held_entry_q <= forward_head.wb;
      held_beat_q  <= forward_beat;
      held_last_q  <= forward_last;
      held_port_q  <= forward_head.port;
      held_slot_q  <= forward_head.slot;
      held_excl_q  <= forward_head.excl;
    end
  end

  // LINE ADDRESS COPIES
  // Two copies of the entry lines, one for the memory beats and one for error events. The
  // send copy is read with the line buffer, so the line lands with its beat.
  line_addr_t send_line;
  line_addr_t error_line;

  slc_ram_1r1w #(
    .WIDTH(LA_W),
    .DEPTH(WBS),
    .MACRO(1'b1)
  ) u_send_line (
    .clk_i  (clk_i),
    .we_i   (commit_alloc),
    .waddr_i(commit_i.wb),
    .wdata_i(commit_line),
    .re_i   (send_go),
    .raddr_i(send_read_entry),
    .rdata_o(send_line)
  );

  slc_ram_1r1w #(
    .WIDTH(LA_W),
    .DEPTH(WBS),
    .MACRO(1'b1)
  ) u_error_line (
    .clk_i  (clk_i),
    .we_i   (commit_alloc),
    .waddr_i(commit_i.wb),
    .wdata_i(commit_line),
    .re_i   (wb_ack_valid_i),
    .raddr_i(wb_ack_i.wb),
    .rdata_o(error_line)
  );

  // MEMORY BEATS
  logic [WB_W-1:0] out_entry_q;
  logic            out_beat_q;
  line_addr_t      out_line_q;
  buf_word_t       out_word_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      stall_q     <= 1'b0;
    end else begin
      if (land) begin
        out_valid_q <= 1'b1;
      end else if (wb_ready_i) begin
        out_valid_q <= 1'b0;
      end
      stall_q <= out_valid_q && !wb_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (land) begin
      out_entry_q <= land_entry_q;
      out_beat_q  <= land_beat_q;
      out_line_q  <= send_line;
      out_word_q  <= ram_word;
    end
  end

  assign wb_valid_o = out_valid_q;
  assign wb_o = '{
    line:   out_line_q,
    wb:     out_entry_q,
    beat:   out_beat_q,
    last:   out_beat_q,
    data:   out_word_q.data,
    strb:   out_word_q.strb,
    poison: out_word_q.poison
  };

  // FORWARDED BEATS
  axi_resp_e rsp_resp;

  always_comb begin
    if (|ram_word.poison) begin
      rsp_resp = RESP_SLVERR;
    end else if (held_excl_q) begin
      rsp_resp = RESP_EXOKAY;
    end else begin
      rsp_resp = RESP_OKAY;
    end
  end

  assign rsp_valid_o = shown_q;
  assign rsp_o = '{
    port:   held_port_q,
    slot:   held_slot_q,
    beat:   held_beat_q,
    last:   held_last_q,
    resp:   rsp_resp,
    data:   ram_word.data,
    poison: ram_word.poison
  };

  // FORWARD GENERATIONS
  // Forwards finish in commit order, so they are tracked in two generations rather than with
  // a counter per entry. New forwards join the current generation. Once every forward of the
  // older one has finished, its flags clear in every entry and the current generation becomes
  // the older one. An entry frees when it holds no flag, which can be up to two generations
  // after its own last forward, because a generation closes only when all its forwards have.
  logic                 current_q;       // generation that new forwards join
  logic [FwdCountW-1:0] older_left_q;    // open forwards of the older generation
  logic [FwdCountW-1:0] forwards_after;  // open forwards after this cycle
  logic                 forward_finish;
  logic                 older_done;

  assign forward_finish = taken && held_last_q;
  assign older_done     = older_left_q == '0;
  assign forwards_after = forward_count + FwdCountW'(held_q && held_last_q) +
                          FwdCountW'(commit_forward) - FwdCountW'(forward_finish);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      current_q    <= 1'b0;
      older_left_q <= '0;
    end else if (older_done) begin
      current_q    <= !current_q;
      older_left_q <= forwards_after;
    end else begin
      older_left_q <= older_left_q - FwdCountW'(forward_finish);
    end
  end

  // ENTRY UPDATE
  // The release goes out from a register in the cycle after the entry is ready, and the entry
  // is idle from then on. A forward that commits in the release cycle was decided before the
  // tag pipeline saw the release. The entry then stays valid for it and is released again
  // once its forwards are done, and the tag pipeline must not add it to its free vector.
  logic [AckDrain-1:0]           drain_valid_q;
  logic [AckDrain-1:0][WB_W-1:0] drain_entry_q;
  logic [WBS-1:0]                ready;
  logic [WBS-1:0]                retire;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      drain_valid_q <= '0;
      drain_entry_q <= '0;
    end else begin
      drain_valid_q <= {drain_valid_q[AckDrain-2:0], wb_ack_valid_i};
      drain_entry_q <= {drain_entry_q[AckDrain-2:0], wb_ack_i.wb};
    end
  end

  for (genvar entry = 0; entry < WBS; entry++) begin : gen_entry
    logic alloc;
    logic forward_here;

    assign alloc        = commit_alloc && commit_i.wb == WB_W'(entry);
    assign forward_here = commit_forward && commit_i.wb == WB_W'(entry);

    assign ready[entry]  = valid_q[entry] && drained_q[entry] && forwards_q[entry] == '0 &&
                           !forward_here && !freed_q[entry];
    assign retire[entry] = freed_q[entry] && !forward_here;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        valid_q[entry]    <= 1'b0;
        around_q[entry]   <= 1'b0;
        got_q[entry]      <= '0;
        sent_q[entry]     <= 1'b0;
        busy_q[entry]     <= 1'b0;
        drained_q[entry]  <= 1'b0;
        forwards_q[entry] <= '0;
        freed_q[entry]    <= 1'b0;
      end else begin
        freed_q[entry] <= ready[entry];
        if (alloc) begin
          valid_q[entry]   <= 1'b1;
          around_q[entry]  <= commit_around;
          got_q[entry]     <= '0;
          sent_q[entry]    <= 1'b0;
          busy_q[entry]    <= 1'b1;
          drained_q[entry] <= 1'b0;
        end else if (retire[entry]) begin
          valid_q[entry] <= 1'b0;
        end
        if (wr_valid_i && wr_wb_i == WB_W'(entry)) begin
          got_q[entry][wr_beat_i] <= 1'b1;
        end
        if (land && land_beat_q && land_entry_q == WB_W'(entry)) begin
          sent_q[entry] <= 1'b1;
        end
        if (wb_ack_valid_i && wb_ack_i.wb == WB_W'(entry)) begin
          busy_q[entry] <= 1'b0;
        end
        if (drain_valid_q[AckDrain-1] && drain_entry_q[AckDrain-1] == WB_W'(entry)) begin
          drained_q[entry] <= 1'b1;
        end
        if (older_done) begin
          forwards_q[entry][!current_q] <= 1'b0;
        end
        if (forward_here) begin
          forwards_q[entry][current_q] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc) begin
        line_q[entry] <= commit_line[LA_W-1:SLICE_BITS];
      end
    end
  end

  assign freed_o = freed_q;

  // WRITE-BACK ERROR EVENT
  logic error_valid_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      error_valid_q <= 1'b0;
    end else begin
      error_valid_q <= wb_ack_valid_i && wb_ack_i.resp[1];
    end
  end

  // The event leaves a register, a cycle after the line is read.
  logic       error_out_q;
  line_addr_t error_line_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      error_out_q <= 1'b0;
    end else begin
      error_out_q <= error_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    error_line_q <= error_line;
  end

  always_comb begin
    err_evt_o       = '0;
    err_evt_o.valid = error_out_q;
    err_evt_o.kind  = ERR_WB_RESP;
    err_evt_o.line  = error_line_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  function automatic logic line_shared();
    for (int unsigned first = 0; first < WBS; first++) begin
      for (int unsigned second = first + 1; second < WBS; second++) begin
        if (valid_q[first] && valid_q[second] && line_q[first] == line_q[second]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // verilog_format: off
  `SLC_ASSERT(lines_unique_a, !line_shared())
  `SLC_ASSERT(victim_or_around_a, !(commit_victim && commit_around))
  `SLC_ASSERT(alloc_free_a, commit_alloc |-> !valid_q[commit_i.wb])
  `SLC_ASSERT(around_has_beats_a, commit_around |-> commit_i.beat_mask != '0)
  `SLC_ASSERT(wr_expected_a,
              wr_valid_i |-> valid_q[wr_wb_i] && !got_q[wr_wb_i][wr_beat_i])
  `SLC_ASSERT(victim_strobes_a, wr_valid_i && !around_q[wr_wb_i] |-> &wr_i.strb)
  `SLC_ASSERT(forward_full_line_a,
              commit_forward |-> valid_q[commit_i.wb] && !around_q[commit_i.wb] &&
                                 (&got_q[commit_i.wb]))
  `SLC_ASSERT(forward_room_a, commit_forward |-> forward_push_ready)
  `SLC_ASSERT(ack_expected_a,
              wb_ack_valid_i |-> valid_q[wb_ack_i.wb] && sent_q[wb_ack_i.wb] &&
                                 busy_q[wb_ack_i.wb])
  `SLC_ASSERT(send_room_a, send_push |-> send_push_ready)
  `SLC_ASSERT(send_count_a, 32'(send_count) <= $countones(valid_q))
  `SLC_ASSERT(shown_held_a, shown_q |-> held_q)
  `SLC_ASSERT(busy_valid_a, (busy_q & ~valid_q) == '0)
  `SLC_ASSERT(freed_valid_a, (freed_q & ~valid_q) == '0)
  `SLC_COVER(forward_at_release_c, |(freed_q & ~retire))
  // verilog_format: on

  // Forward generations against a counter per entry
  logic [WBS-1:0][FwdCountW-1:0] open_forwards_q;
  logic [WBS-1:0]                forwards_counted;
  logic [WBS-1:0]                forwards_flagged;
  logic [FwdCountW:0]            forwards_open;
  logic [1:0]                    idle_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      open_forwards_q <= '0;
      idle_q          <= '0;
    end else begin
      for (int unsigned entry = 0; entry < WBS; entry++) begin
        open_forwards_q[entry] <= open_forwards_q[entry] +
          FwdCountW'(commit_forward && commit_i.wb == WB_W'(entry)) -
          FwdCountW'(forward_finish && held_entry_q == WB_W'(entry));
      end
      idle_q <= {idle_q[0], forwards_open == '0 && !commit_forward};
    end
  end

  always_comb begin
    for (int unsigned entry = 0; entry < WBS; entry++) begin
      forwards_counted[entry] = open_forwards_q[entry] != '0;
      forwards_flagged[entry] = forwards_q[entry] != '0;
    end
  end

  assign forwards_open = (FwdCountW + 1)'(forward_count) + (FwdCountW + 1)'(held_q && held_last_q);

  // verilog_format: off
  `SLC_ASSERT(forwards_flagged_a, (forwards_counted & ~forwards_flagged) == '0)
  `SLC_ASSERT(older_left_a, (FwdCountW + 1)'(older_left_q) <= forwards_open)
  `SLC_ASSERT(forwards_open_a, 32'(forwards_open) <= FwdDepth + 1)
  `SLC_ASSERT(forwards_clear_a, idle_q == 2'b11 |-> forwards_flagged == '0)
  `SLC_COVER(release_late_c, |(valid_q & drained_q & forwards_flagged & ~forwards_counted))
  `SLC_COVER(generations_both_c, forwards_q[commit_i.wb] == 2'b11)
  `SLC_COVER(drop_behind_read_c, drop && send_go)
  `SLC_COVER(drop_retry_c, drop && land_retry_q)
  `SLC_COVER(drop_at_head_c, drop_at_head)
  // verilog_format: on

  // Beat 1 of an entry lands right after its beat 0
  logic             landed_first_q;
  logic [WB_W-1:0]  landed_entry_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      landed_first_q <= 1'b0;
      landed_entry_q <= '0;
    end else if (land) begin
      landed_first_q <= !land_beat_q;
      landed_entry_q <= land_entry_q;
    end
  end

  // verilog_format: off
  `SLC_ASSERT(send_order_a, land |-> land_beat_q == landed_first_q &&
                                     (!land_beat_q || land_entry_q == landed_entry_q))
  `SLC_ASSERT(wb_stable_a, wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o))
  // verilog_format: on
`endif

endmodule
