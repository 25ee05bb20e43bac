// Proof harness of the replay queue's age order, with a reference view of the queue kept from its ports.
module replay_age_harness
  import slc_pkg::*;
  import slc_tagpipe_pkg::*;
(
  input  logic                    clk_i,
  input  logic                    rst_ni,
  input  logic                    park_valid_i,
  input  logic                    park_new_i,
  input  logic [1:0]              park_entry_i,
  input  req_t                    park_req_i,
  input  logic [2:0]              park_wait_i,
  input  logic [WAIT_INDEX_W-1:0] park_index_i,
  input  logic                    park_woken_i,
  input  logic                    release_valid_i,
  input  logic [1:0]              release_entry_i,
  input  logic                    issue_ready_i,
  input  line_addr_t              cam_line_i,
  input  logic                    cam_replay_i,
  input  logic [1:0]              cam_entry_i,
  input  logic [MSHRS-1:0]        mshr_freed_i,
  input  logic [WBS-1:0]          wb_freed_i
);

  localparam int unsigned Entries = 4;
  localparam int unsigned EntryW = 2;

  logic                              issue_valid;
  logic [EntryW-1:0]                 issue_entry;
  line_addr_t                        issue_line;
  logic [SET_W-1:0]                  issue_set;
  replay_payload_t                   payload;
  logic [Entries-1:0]                cam_match;
  logic [Entries-1:0][Entries-1:0]   older_out;
  logic [EntryW:0]                   count;

  slc_replay #(
    .SLICE_BITS (3),
    .ENTRIES    (Entries)
  ) dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .park_valid_i    (park_valid_i),
    .park_new_i      (park_new_i),
    .park_entry_i    (park_entry_i),
    .park_req_i      (park_req_i),
    .park_wait_i     (wait_e'(park_wait_i)),
    .park_index_i    (park_index_i),
    .park_woken_i    (park_woken_i),
    .park_wb_i       (1'b0),
    .release_valid_i (release_valid_i),
    .release_entry_i (release_entry_i),
    .issue_valid_o   (issue_valid),
    .issue_entry_o   (issue_entry),
    .issue_line_o    (issue_line),
    .issue_set_o     (issue_set),
    .issue_ready_i   (issue_ready_i),
    .payload_o       (payload),
    .cam_line_i      (cam_line_i),
    .cam_replay_i    (cam_replay_i),
    .cam_entry_i     (cam_entry_i),
    .cam_match_o     (cam_match),
    .older_o         (older_out),
    .mshr_freed_i    (mshr_freed_i),
    .wb_freed_i      (wb_freed_i),
    .wb_spare_i      (wb_freed_i),
    .keep_wake_i     (1'b0),
    .keep_wake_entry_i ('0),
    .keep_valid_o    (),
    .keep_entry_o    (),
    .count_o         (count)
  );

  // RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  // REFERENCE VIEW
  // Kept from the ports only: which entries hold ops, which replay, what each waits for,
  // the order they parked in, and the order the replays were issued in.
  logic [Entries-1:0]               valid_q;
  logic [Entries-1:0]               busy_q;
  logic [Entries-1:0]               woken_q;
  logic [Entries-1:0][2:0]          kind_q;
  logic [Entries-1:0][WAIT_INDEX_W-1:0] index_q;
  logic [Entries-1:0][Entries-1:0]  older_q;        // [i][j]: i parked before j
  logic [Entries-1:0][Entries-1:0]  issued_first_q; // [i][j]: both replay, i issued first
  logic                             released_q;     // commit of the last cycle
  logic                             woke_q;
  logic                             replayed_q;
  logic [EntryW-1:0]                committed_q;
  logic                             issued_q;
  logic [MSHRS-1:0]                 mshr_freed_q;   // releases reach the wake-up a cycle later
  logic [WBS-1:0]                   wb_freed_q;

  logic                             issue;
  logic [EntryW-1:0]                free_entry;
  logic [EntryW-1:0]                parked_entry;
  logic [Entries-1:0]               miss;
  logic [Entries-1:0]               wake;
  logic [Entries-1:0]               barrier;
  logic [Entries-1:0]               ready;

  function automatic logic resource_met(logic [2:0] kind, logic [WAIT_INDEX_W-1:0] index,
                                        logic [MSHRS-1:0] mshrs, logic [WBS-1:0] wbs);
    case (kind)
      3'd1:    return (mshrs != '0) || (wbs != '0);
      3'd2:    return mshrs[index];
      3'd3:    return wbs[index[WB_W-1:0]];
      3'd5:    return mshrs != '0;
      3'd4:    return 1'b0;
      default: return 1'b1;
    endcase
  endfunction

  assign issue = issue_valid && issue_ready_i;

  always_comb begin
    free_entry = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) free_entry = EntryW'(entry);
    end
    parked_entry = park_new_i ? free_entry : park_entry_i;
  end

  always_comb begin
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      miss[entry] = (kind_q[entry] == 3'd1) || (kind_q[entry] == 3'd5);
      wake[entry] = resource_met(kind_q[entry], index_q[entry], mshr_freed_q, wb_freed_q) ||
                    (released_q && kind_q[entry] == 3'd4 && index_q[entry] == WAIT_INDEX_W'(committed_q)) ||
                    (woke_q && committed_q == EntryW'(entry));
    end
  end

  // A parked miss is ready only with no older parked miss or replay, counting an entry
  // that left them in the last cycle.
  always_comb begin
    barrier = valid_q & (miss | busy_q);
    if (replayed_q) barrier[committed_q] = 1'b1;
    for (int unsigned entry = 0; entry < Entries; entry++) begin
      ready[entry] = valid_q[entry] && !busy_q[entry] && woken_q[entry];
      for (int unsigned other = 0; other < Entries; other++) begin
        if (miss[entry] && barrier[other] && older_q[other][entry]) ready[entry] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      busy_q     <= '0;
      woken_q    <= '0;
      released_q <= 1'b0;
      woke_q     <= 1'b0;
      replayed_q <= 1'b0;
      issued_q   <= 1'b0;
      mshr_freed_q <= '0;
      wb_freed_q   <= '0;
    end else begin
      mshr_freed_q <= mshr_freed_i;
      wb_freed_q   <= wb_freed_i;
      for (int unsigned entry = 0; entry < Entries; entry++) begin
        if (valid_q[entry] && !busy_q[entry] && wake[entry]) woken_q[entry] <= 1'b1;
      end
      if (issue) begin
        busy_q[issue_entry]  <= 1'b1;
        woken_q[issue_entry] <= 1'b0;
        for (int unsigned other = 0; other < Entries; other++) begin
          issued_first_q[other][issue_entry] <= busy_q[other];
          issued_first_q[issue_entry][other] <= 1'b0;
        end
      end
      if (park_valid_i) begin
        valid_q[parked_entry] <= 1'b1;
        busy_q[parked_entry]  <= 1'b0;
        woken_q[parked_entry] <= 1'b0;
        kind_q[parked_entry]  <= park_wait_i;
        index_q[parked_entry] <= park_index_i;
        if (park_new_i) begin
          for (int unsigned other = 0; other < Entries; other++) begin
            older_q[other][parked_entry] <= EntryW'(other) != parked_entry;
            older_q[parked_entry][other] <= 1'b0;
          end
        end
      end
      if (release_valid_i) begin
        valid_q[release_entry_i] <= 1'b0;
        busy_q[release_entry_i]  <= 1'b0;
        woken_q[release_entry_i] <= 1'b0;
      end
      released_q  <= release_valid_i;
      woke_q      <= park_valid_i && park_woken_i;
      replayed_q  <= release_valid_i || (park_valid_i && !park_new_i);
      committed_q <= release_valid_i ? release_entry_i : parked_entry;
      issued_q    <= issue;
    end
  end

  // INTERFACE RULES
  // One commit a cycle, a new park only with a free entry, a replay commits only its own
  // entry and in the order the replays were issued, and waits name an existing resource.
  logic replay_commit;
  logic [EntryW-1:0] replay_entry;

  assign replay_commit = release_valid_i || (park_valid_i && !park_new_i);
  assign replay_entry  = release_valid_i ? release_entry_i : park_entry_i;

  always_comb begin
    if (started_q && rst_ni) begin
      assume (!(park_valid_i && release_valid_i));
      if (park_valid_i && park_new_i) assume (valid_q != '1);
      if (replay_commit) begin
        assume (valid_q[replay_entry] && busy_q[replay_entry]);
        for (int unsigned other = 0; other < Entries; other++) begin
          assume (!(busy_q[other] && issued_first_q[other][replay_entry]));
        end
      end
      if (park_valid_i) begin
        assume (park_wait_i <= 3'd5);
        if (park_wait_i == 3'd2) assume (park_index_i < WAIT_INDEX_W'(MSHRS));
        if (park_wait_i == 3'd3) assume (park_index_i < WAIT_INDEX_W'(WBS));
        if (park_wait_i == 3'd4) assume (park_index_i < WAIT_INDEX_W'(Entries));
      end
    end
  end

  // PROPERTIES
  // Age order: the offer is the oldest ready entry, and it is there whenever one is ready,
  // except in the cycle after an issue. Miss order: a parked miss replays with no older
  // parked miss or replay, and leaves the queue with no older parked miss behind it.
  logic offer_oldest;
  logic offer_present;
  logic miss_issue_order;
  logic miss_release_order;

  always_comb begin
    offer_oldest       = !issue_valid || ready[issue_entry];
    miss_issue_order   = 1'b1;
    miss_release_order = 1'b1;
    for (int unsigned other = 0; other < Entries; other++) begin
      if (issue_valid && ready[other] && older_q[other][issue_entry]) offer_oldest = 1'b0;
      if (issue && miss[issue_entry] && valid_q[other] && (miss[other] || busy_q[other]) &&
          older_q[other][issue_entry]) begin
        miss_issue_order = 1'b0;
      end
      if (release_valid_i && miss[release_entry_i] && valid_q[other] && miss[other] &&
          older_q[other][release_entry_i]) begin
        miss_release_order = 1'b0;
      end
    end
    offer_present = issued_q || (issue_valid == (ready != '0));
  end

  always_comb begin
    if (started_q && rst_ni) begin
      assert (offer_oldest);
      assert (offer_present);
      assert (miss_issue_order);
      assert (miss_release_order);
    end
  end

endmodule
