// Write-back entries of one slice: dirty victims and write-arounds on their way to memory.
module slc_wb
  import slc_pkg::*;
(
  input  logic            clk_i,
  input  logic            rst_ni,

  // LOOKUP AT T1
  input  line_addr_t      lookup_line_i,
  output wb_cam_t         cam_o,
  output logic            free_valid_o,
  output logic [WB_W-1:0] free_index_o,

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
  // An entry is freed this many cycles after its B response at the earliest, so a forward
  // decided on an older lookup still finds the line buffer intact.
  localparam int unsigned AckDrain = 6;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [WB_W-1:0]      wb;
    logic [BEATS-1:0]     beat_mask;
    logic                 crit_beat;
    logic [PORT_W-1:0]    port;
    logic [RB_SLOT_W-1:0] slot;
    logic                 excl;
  } forward_t;

  // ENTRY STATE
  logic       [WBS-1:0]              valid_q;
  logic       [WBS-1:0]              around_q;     // write-around with strobes
  logic       [WBS-1:0][BEATS-1:0]   got_q;
  logic       [WBS-1:0]              sent_q;
  logic       [WBS-1:0]              acked_q;
  logic       [WBS-1:0]              drained_q;
  logic       [WBS-1:0][FwdCountW-1:0] forwards_q;  // forwards queued or in progress
  line_addr_t [WBS-1:0]              line_q;

  assign wb_busy_o = valid_q & ~acked_q;

  // COMMIT DECODE
  logic commit_victim;
  logic commit_around;
  logic commit_forward;

  assign commit_victim  = commit_i.valid && commit_i.victim;
  assign commit_around  = commit_i.valid && commit_i.outcome == OUT_WR_AROUND;
  assign commit_forward = commit_i.valid && commit_i.outcome == OUT_RD_FORWARD;

  // CAM
  logic                 forward_room;
  logic [FwdCountW-1:0] forward_count;
  logic [WBS-1:0]       line_match;
  logic [WBS-1:0]       full_line;

  assign forward_room = 32'(forward_count) + FwdSlack <= FwdDepth;

  always_comb begin
    cam_o = '0;
    for (int unsigned entry = 0; entry < WBS; entry++) begin
      line_match[entry] = valid_q[entry] && line_q[entry] == lookup_line_i;
      full_line[entry]  = !around_q[entry] && (&got_q[entry]) && !acked_q[entry];
      if (line_match[entry]) cam_o.index = WB_W'(entry);
    end
    cam_o.hit       = |line_match;
    cam_o.full_line = |(line_match & full_line) && forward_room;
  end

  // FREE ENTRY
  logic [WBS-1:0] free_vector;

  always_comb begin
    free_vector = ~valid_q;
    if (commit_victim || commit_around) free_vector[commit_i.wb] = 1'b0;
    free_valid_o = |free_vector;
    free_index_o = '0;
    for (int entry = WBS - 1; entry >= 0; entry--) begin
      if (free_vector[entry]) free_index_o = WB_W'(entry);
    end
  end

  // SEND ORDER
  logic            send_push;
  logic            send_valid;
  logic            send_pop;
  logic [WB_W-1:0] send_entry;
  logic [WB_W:0]   send_count;
  logic            send_push_ready;
  logic [BEATS-1:0] wr_onehot;

  assign wr_ready_o = 1'b1;
  assign wr_onehot  = BEATS'(1) << wr_beat_i;
  assign send_push  = wr_valid_i && (&(got_q[wr_wb_i] | wr_onehot));

  slc_fifo #(
    .T    (logic [WB_W-1:0]),
    .DEPTH(WBS)
  ) u_send_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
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
    wb:        commit_i.wb,
    beat_mask: commit_i.beat_mask,
    crit_beat: commit_i.crit_beat,
    port:      commit_i.port,
    slot:      commit_i.rb_slot,
    excl:      commit_i.excl
  };

  slc_fifo #(
    .T    (forward_t),
    .DEPTH(FwdDepth)
  ) u_forward_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(commit_forward),
    .push_ready_o(forward_push_ready),
    .push_data_i (forward_in),
    .pop_valid_o (forward_valid),
    .pop_ready_i (forward_pop),
    .pop_data_o  (forward_head),
    .count_o     (forward_count)
  );

  // READ PORT
  // Sends and forwards alternate when both are waiting.
  logic                 send_beat_q;
  logic                 forward_second_q;
  logic                 prefer_forward_q;
  logic                 send_room;
  logic                 rsp_room;
  logic                 send_go;
  logic                 forward_go;
  logic                 forward_first;
  logic                 forward_beat;
  logic                 forward_last;

  assign forward_first = forward_head.beat_mask[forward_head.crit_beat] ? forward_head.crit_beat :
                                                                          !forward_head.crit_beat;
  assign forward_beat  = forward_second_q ? !forward_first : forward_first;
  assign forward_last  = forward_second_q || !(&forward_head.beat_mask);

  always_comb begin
    send_go    = 1'b0;
    forward_go = 1'b0;
    if (send_valid && send_room && forward_valid && rsp_room) begin
      forward_go = prefer_forward_q;
      send_go    = !prefer_forward_q;
    end else begin
      send_go    = send_valid && send_room;
      forward_go = forward_valid && rsp_room;
    end
  end

  assign send_pop    = send_go && send_beat_q;
  assign forward_pop = forward_go && forward_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_beat_q      <= 1'b0;
      forward_second_q <= 1'b0;
      prefer_forward_q <= 1'b0;
    end else begin
      if (send_go) send_beat_q <= !send_beat_q;
      if (forward_go) forward_second_q <= !forward_last;
      if (send_go || forward_go) prefer_forward_q <= send_go;
    end
  end

  // ENTRY UPDATE
  logic [AckDrain-1:0]           drain_valid_q;
  logic [AckDrain-1:0][WB_W-1:0] drain_entry_q;
  logic [WBS-1:0]                release_entry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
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
    logic forward_done;

    assign alloc        = (commit_victim || commit_around) && commit_i.wb == WB_W'(entry);
    assign forward_here = commit_forward && commit_i.wb == WB_W'(entry);
    assign forward_done = forward_pop && forward_head.wb == WB_W'(entry);

    assign release_entry[entry] = valid_q[entry] && drained_q[entry] &&
                                  forwards_q[entry] == '0 && !forward_here;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[entry]    <= 1'b0;
        around_q[entry]   <= 1'b0;
        got_q[entry]      <= '0;
        sent_q[entry]     <= 1'b0;
        acked_q[entry]    <= 1'b0;
        drained_q[entry]  <= 1'b0;
        forwards_q[entry] <= '0;
      end else begin
        if (alloc) begin
          valid_q[entry]   <= 1'b1;
          around_q[entry]  <= commit_around;
          got_q[entry]     <= '0;
          sent_q[entry]    <= 1'b0;
          acked_q[entry]   <= 1'b0;
          drained_q[entry] <= 1'b0;
        end else if (release_entry[entry]) begin
          valid_q[entry] <= 1'b0;
        end
        if (wr_valid_i && wr_wb_i == WB_W'(entry)) begin
          got_q[entry][wr_beat_i] <= 1'b1;
        end
        if (send_pop && send_entry == WB_W'(entry)) begin
          sent_q[entry] <= 1'b1;
        end
        if (wb_ack_valid_i && wb_ack_i.wb == WB_W'(entry)) begin
          acked_q[entry] <= 1'b1;
        end
        if (drain_valid_q[AckDrain-1] && drain_entry_q[AckDrain-1] == WB_W'(entry)) begin
          drained_q[entry] <= 1'b1;
        end
        forwards_q[entry] <= forwards_q[entry] + FwdCountW'(forward_here) -
                             FwdCountW'(forward_done);
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc) begin
        line_q[entry] <= commit_around ? commit_i.line : commit_i.victim_line;
      end
    end
  end

  assign freed_o = release_entry;

  // LINE BUFFER
  typedef struct packed {
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [BEAT_STRB_W-1:0]    strb;
    logic [BEAT_W-1:0]         data;
  } buf_word_t;

  logic                   read_valid_q;
  logic                   read_send_q;
  logic [WB_W-1:0]        read_entry_q;
  logic                   read_beat_q;
  logic                   read_last_q;
  line_addr_t             read_line_q;
  logic [PORT_W-1:0]      read_port_q;
  logic [RB_SLOT_W-1:0]   read_slot_q;
  logic                   read_excl_q;
  buf_word_t              ram_word;
  logic [WB_W-1:0]        read_entry;
  logic                   read_beat;

  assign read_entry = send_go ? send_entry : forward_head.wb;
  assign read_beat  = send_go ? send_beat_q : forward_beat;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= send_go || forward_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_go || forward_go) begin
      read_send_q    <= send_go;
      read_entry_q   <= read_entry;
      read_beat_q    <= read_beat;
      read_last_q    <= send_go ? send_beat_q : forward_last;
      read_line_q    <= line_q[read_entry];
      read_port_q    <= forward_head.port;
      read_slot_q    <= forward_head.slot;
      read_excl_q    <= forward_head.excl;
    end
  end

  // MEMORY BEATS
  wb_beat_t              out_beat;
  logic                  out_push;
  logic                  out_push_ready;
  logic [OutCountW-1:0]  out_count;

  assign out_push = read_valid_q && read_send_q;
  assign out_beat = '{
    line:   read_line_q,
    wb:     read_entry_q,
    beat:   read_beat_q,
    last:   read_last_q,
    data:   ram_word.data,
    strb:   ram_word.strb,
    poison: ram_word.poison
  };
  assign send_room = 32'(out_count) + 32'(out_push) < OutDepth + 32'(wb_valid_o && wb_ready_i);

  slc_fifo #(
    .T    (wb_beat_t),
    .DEPTH(OutDepth)
  ) u_out_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(out_push),
    .push_ready_o(out_push_ready),
    .push_data_i (out_beat),
    .pop_valid_o (wb_valid_o),
    .pop_ready_i (wb_ready_i),
    .pop_data_o  (wb_o),
    .count_o     (out_count)
  );

  // FORWARDED BEATS
  rd_rsp_t              rsp_beat;
  logic                 rsp_push;
  logic                 rsp_push_ready;
  logic [OutCountW-1:0] rsp_count;
  axi_resp_e            rsp_resp;

  always_comb begin
    if (|ram_word.poison) begin
      rsp_resp = RESP_SLVERR;
    end else if (read_excl_q) begin
      rsp_resp = RESP_EXOKAY;
    end else begin
      rsp_resp = RESP_OKAY;
    end
  end

  assign rsp_push = read_valid_q && !read_send_q;
  assign rsp_beat = '{
    port:   read_port_q,
    slot:   read_slot_q,
    beat:   read_beat_q,
    last:   read_last_q,
    resp:   rsp_resp,
    data:   ram_word.data,
    poison: ram_word.poison
  };
  assign rsp_room = 32'(rsp_count) + 32'(rsp_push) < OutDepth + 32'(rsp_valid_o && rsp_ready_i);

  slc_fifo #(
    .T    (rd_rsp_t),
    .DEPTH(OutDepth)
  ) u_rsp_fifo (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(rsp_push),
    .push_ready_o(rsp_push_ready),
    .push_data_i (rsp_beat),
    .pop_valid_o (rsp_valid_o),
    .pop_ready_i (rsp_ready_i),
    .pop_data_o  (rsp_o),
    .count_o     (rsp_count)
  );

  // WRITE-BACK ERROR EVENT
  err_evt_t err_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_evt_q <= '0;
    end else begin
      err_evt_q       <= '0;
      err_evt_q.valid <= wb_ack_valid_i && wb_ack_i.resp[1];
      err_evt_q.kind  <= ERR_WB_RESP;
      err_evt_q.line  <= line_q[wb_ack_i.wb];
    end
  end

  assign err_evt_o = err_evt_q;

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

  `SLC_ASSERT(lines_unique_a, !line_shared())
  `SLC_ASSERT(victim_or_around_a, !(commit_victim && commit_around))
  `SLC_ASSERT(alloc_free_a, commit_victim || commit_around |-> !valid_q[commit_i.wb])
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
                                 !acked_q[wb_ack_i.wb])
  `SLC_ASSERT(send_room_a, send_push |-> send_push_ready)
  `SLC_ASSERT(send_count_a, 32'(send_count) <= $countones(valid_q))
  `SLC_ASSERT(out_room_a, out_push |-> out_push_ready)
  `SLC_ASSERT(rsp_room_a, rsp_push |-> rsp_push_ready)
  `SLC_ASSERT(wb_stable_a, wb_valid_o && !wb_ready_i |=> wb_valid_o && $stable(wb_o))
`endif

endmodule
