// Random-traffic testbench for the crossbar with slice and port models.
module tb_slc_xbar;
  import slc_pkg::*;

`ifdef SLC_VARIANT_SLC2
  localparam variant_e Variant = VARIANT_SLC2;
`else
  localparam variant_e Variant = VARIANT_SLC8;
`endif
  localparam int P = num_ports(Variant);
  localparam int S = num_slices(Variant);
  localparam int CreditDelay = 3;  // cycles from a credit pulse to its use at the port
  localparam int WireStages = 2;
  localparam int ReadQueueDepth = 4;  // read requests a port can have waiting in the crossbar
  localparam int TrafficCycles = 12000;
  localparam int StreamCycles = 3000;
  localparam int ResetCycle = 5000;
  localparam int SaturateCycles = 1500;
  localparam int SkewCycles = 4000;
  localparam int Watchdog = 60000;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   released = 0;     // rising edges since reset was released
  bit   active;           // the crossbar may take transfers
  bit   reset_seen = 1'b0;

  always #1 clk = ~clk;

  // A release in cycle r passes the crossbar's reset stage, and every ready stays low through
  // cycle r + 1.
  always @(posedge clk) released <= rst_n ? released + 1 : 0;

  assign active = rst_n && released >= 2;

  // The reset at time zero can come before the flops wait on its edge, and the flops below the
  // crossbar's reset stage then keep their initial values up to the first rising edge in reset.
  // Checks on reset start after that edge.
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  logic     [P-1:0]              port_rd_valid;
  logic     [P-1:0]              port_rd_ready;
  rd_req_t  [P-1:0]              port_rd;
  logic     [P-1:0][SLICE_W-1:0] port_rd_slice;
  logic     [P-1:0]              port_wr_valid;
  logic     [P-1:0]              port_wr_ready;
  wr_beat_t [P-1:0]              port_wr;
  logic     [P-1:0][SLICE_W-1:0] port_wr_slice;
  logic     [P-1:0]              port_rsp_valid;
  rd_rsp_t  [P-1:0]              port_rsp;
  logic     [P-1:0]              port_ack_valid;
  wr_ack_t  [P-1:0]              port_ack;
  logic     [S-1:0]              slice_rd_valid;
  rd_req_t  [S-1:0]              slice_rd;
  logic     [S-1:0][P-1:0]       slice_rd_credit;
  logic     [S-1:0]              slice_wr_valid;
  wr_beat_t [S-1:0]              slice_wr;
  logic     [S-1:0][P-1:0]       slice_wr_credit;
  logic     [S-1:0][P-1:0]       slice_rsp_valid;
  rd_rsp_t  [S-1:0][P-1:0]       slice_rsp;
  logic     [S-1:0][P-1:0]       slice_rsp_ready;
  logic     [S-1:0][P-1:0]       slice_ack_valid;
  wr_ack_t  [S-1:0][P-1:0]       slice_ack;
  logic     [S-1:0][P-1:0]       slice_ack_ready;

  slc_xbar #(
    .NUM_PORTS  (P),
    .NUM_SLICES (S)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .port_rd_valid_i   (port_rd_valid),
    .port_rd_ready_o   (port_rd_ready),
    .port_rd_i         (port_rd),
    .port_rd_slice_i   (port_rd_slice),
    .port_wr_valid_i   (port_wr_valid),
    .port_wr_ready_o   (port_wr_ready),
    .port_wr_i         (port_wr),
    .port_wr_slice_i   (port_wr_slice),
    .port_rsp_valid_o  (port_rsp_valid),
    .port_rsp_o        (port_rsp),
    .port_ack_valid_o  (port_ack_valid),
    .port_ack_o        (port_ack),
    .slice_rd_valid_o  (slice_rd_valid),
    .slice_rd_o        (slice_rd),
    .slice_rd_credit_i (slice_rd_credit),
    .slice_wr_valid_o  (slice_wr_valid),
    .slice_wr_o        (slice_wr),
    .slice_wr_credit_i (slice_wr_credit),
    .slice_rsp_valid_i (slice_rsp_valid),
    .slice_rsp_i       (slice_rsp),
    .slice_rsp_ready_o (slice_rsp_ready),
    .slice_ack_valid_i (slice_ack_valid),
    .slice_ack_i       (slice_ack),
    .slice_ack_ready_o (slice_ack_ready)
  );

  typedef struct {
    rd_req_t req;
    int      slice;
    int      cycle;  // handshake at the port
  } queued_rd_t;

  typedef struct {
    int slice;
    int cycle;  // handshake at the port
    bit start;  // first beat of a line op
  } held_wr_t;

  // MODEL STATE
  int          cycle;
  int          errors;
  bit          traffic;       // ports and slices generate new work
  bit          saturate;      // every response queue presents a beat each cycle
  int unsigned rd_rate;       // percent per cycle
  int unsigned wr_rate;
  int unsigned rsp_rate;
  int unsigned credit_rate;
  bit          skew;          // every source has a rate of its own
  int unsigned rd_rate_of [P];
  int unsigned wr_rate_of [P];
  int unsigned rsp_rate_of [S][P];

  rd_req_t  exp_rd  [P][S][$];
  wr_beat_t exp_wr  [P][S][$];
  rd_rsp_t  exp_rsp [P][S][$];
  wr_ack_t  exp_ack [P][S][$];
  rd_req_t  slice_fifo [S][P][$];   // slice read input FIFOs
  int       wdb_ops [S][P];          // write ops holding a buffer line
  int       wdb_done [S][P];         // of those, complete and releasable
  bit       wr_open [S];
  int       wr_open_port [S];
  int       rd_sure [P][S];          // read credits held in the cycle of the take
  int       wr_sure [P][S];
  int       rd_ret_stamp [P][S][$]; // cycles of credit pulses not yet usable
  int       wr_ret_stamp [P][S][$];
  int       rd_wait [P];             // takes by others at the slice of the queue head
  queued_rd_t rd_queued [P][$];      // taken from the port, not yet seen at a slice
  bit       rd_offer_hist [P][4];    // port valid, ready and crossbar active by cycle mod 4
  bit       rd_ready_hist [P][4];
  bit       active_hist [4];
  held_wr_t wr_held [P][$];          // taken from the port, not yet seen at a slice
  bit       wr_locked [S];           // as of the grant cycle being checked
  bit       wr_ready_hist [P][4];
  int       wr_wait [P];
  longint   wr_landed [P];
  int       rsp_held [2][S][P][$];   // take cycles of beats not yet at the port, responses then acks
  bit       rsp_ready_hist [2][S][P][4];
  int       rsp_wait [2][S][P];
  longint   rsp_landed [2][S][P];
  int       port_wr_beats_left [P];
  int       rsp_seq [S][P];
  int       ack_seq [S][P];
  int       rd_seq [P];
  longint rd_sent, wr_sent, rsp_sent, ack_sent;
  longint rd_got, wr_got, rsp_got, ack_got;
  longint rd_two_taken, rd_second_ahead, rd_queue_full;
  int max_rd_wait, max_wr_wait, max_rsp_wait, max_ack_wait;
  int sat_busy[P];

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  task automatic fail(string text);
    errors++;
    $display("%%Error: cycle %0d: %s", cycle, text);
  endtask

  function automatic void model_reset();
    for (int p = 0; p < P; p++) begin
      for (int s = 0; s < S; s++) begin
        exp_rd[p][s].delete();
        exp_wr[p][s].delete();
        exp_rsp[p][s].delete();
        exp_ack[p][s].delete();
        slice_fifo[s][p].delete();
        wdb_ops[s][p]  = 0;
        wdb_done[s][p] = 0;
        rd_sure[p][s]  = RD_CREDITS;
        wr_sure[p][s]  = WR_CREDITS;
        rd_ret_stamp[p][s].delete();
        wr_ret_stamp[p][s].delete();
        for (int channel = 0; channel < 2; channel++) begin
          rsp_held[channel][s][p].delete();
          rsp_wait[channel][s][p] = 0;
        end
      end
      rd_wait[p] = 0;
      wr_wait[p] = 0;
      rd_queued[p].delete();
      wr_held[p].delete();
      port_wr_beats_left[p] = 0;
    end
    for (int s = 0; s < S; s++) begin
      wr_open[s]   = 1'b0;
      wr_locked[s] = 1'b0;
    end
  endfunction

  function automatic rd_req_t random_rd(int p);
    rd_req_t req;
    req.line      = {$urandom, $urandom};
    req.beat_mask = BEATS'($urandom_range(1, 3));
    req.crit_beat = 1'($urandom);
    req.part      = PART_W'($urandom);
    req.hint      = hint_e'($urandom_range(3));
    req.excl      = 1'($urandom);
    req.port      = PORT_W'(p);
    req.id        = S_ID_W'($urandom);
    req.slot      = RB_SLOT_W'(rd_seq[p]);
    rd_seq[p]++;
    return req;
  endfunction

  function automatic wr_beat_t random_wr_first(int p, bit two_beats);
    wr_beat_t beat;
    beat.hdr.line      = {$urandom, $urandom};
    beat.hdr.beat_mask = two_beats ? 2'b11 : BEATS'($urandom_range(1, 2));
    beat.hdr.part      = PART_W'($urandom);
    beat.hdr.hint      = hint_e'($urandom_range(3));
    beat.hdr.excl      = 1'($urandom);
    beat.hdr.port      = PORT_W'(p);
    beat.hdr.id        = S_ID_W'($urandom);
    beat.hdr.slot      = WR_SLOT_W'($urandom);
    beat.beat          = two_beats ? 1'b0 : beat.hdr.beat_mask[1];
    beat.last          = !two_beats;
    beat.data          = {8{$urandom}};
    beat.strb          = $urandom;
    beat.poison        = WORDS_PER_BEAT'($urandom);
    return beat;
  endfunction

  // PORT DRIVERS
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      int s;
      int unsigned rd_chance;
      int unsigned wr_chance;
      rd_chance = skew ? rd_rate_of[p] : rd_rate;
      wr_chance = skew ? wr_rate_of[p] : wr_rate;

      // read requests
      if (rst_n && port_rd_valid[p] && port_rd_ready[p]) begin
        s = int'(port_rd_slice[p]);
        exp_rd[p][s].push_back(port_rd[p]);
        rd_queued[p].push_back('{req: port_rd[p], slice: s, cycle: cycle});
        rd_sent++;
        port_rd_valid[p] <= 1'b0;
        if (traffic && chance(rd_chance)) begin
          port_rd[p]       <= random_rd(p);
          port_rd_slice[p] <= SLICE_W'($urandom_range(S - 1));
          port_rd_valid[p] <= 1'b1;
        end
      end else if (!port_rd_valid[p] && traffic && chance(rd_chance)) begin
        port_rd[p]       <= random_rd(p);
        port_rd_slice[p] <= SLICE_W'($urandom_range(S - 1));
        port_rd_valid[p] <= 1'b1;
      end

      // write beats, both beats of a line op on consecutive cycles
      if (rst_n && port_wr_valid[p] && port_wr_ready[p]) begin
        s = int'(port_wr_slice[p]);
        exp_wr[p][s].push_back(port_wr[p]);
        wr_held[p].push_back('{slice: s, cycle: cycle, start: port_wr_beats_left[p] == 0});
        wr_sent++;
        port_wr_valid[p] <= 1'b0;
        if (!port_wr[p].last) begin
          wr_beat_t next;
          next        = port_wr[p];
          next.beat   = 1'b1;
          next.last   = 1'b1;
          next.data   = {8{$urandom}};
          next.strb   = $urandom;
          port_wr[p]       <= next;
          port_wr_valid[p] <= 1'b1;
          port_wr_beats_left[p] = 1;
        end else begin
          port_wr_beats_left[p] = 0;
          if (traffic && chance(wr_chance)) begin
            port_wr[p]       <= random_wr_first(p, chance(70));
            port_wr_slice[p] <= SLICE_W'($urandom_range(S - 1));
            port_wr_valid[p] <= 1'b1;
          end
        end
      end else if (!port_wr_valid[p] && traffic && chance(wr_chance)) begin
        port_wr[p]       <= random_wr_first(p, chance(70));
        port_wr_slice[p] <= SLICE_W'($urandom_range(S - 1));
        port_wr_valid[p] <= 1'b1;
        port_wr_beats_left[p] = 0;
      end
    end
  end

  // WRITE LANDINGS
  // A beat taken from a port in cycle t is accepted by its slice in some cycle g >= t and seen
  // there in g + WireStages, and it landed if g > t. This block checks the grants of cycle g: the
  // credit of each op start, a slice that stays idle while an op start for it holds a credit,
  // the lock, the wait of a landed op start and the port's ready in cycle g + 1, which must be
  // high exactly when no beat taken by cycle g is left over. A credit pulse stamped k is usable
  // by a grant in cycle k + CreditDelay + 1.
  always @(posedge clk) begin
    int g;
    g = cycle - WireStages;
    for (int p = 0; p < P; p++) wr_ready_hist[p][cycle%4] = rst_n && port_wr_ready[p];

    for (int p = 0; p < P; p++) begin
      for (int s = 0; s < S; s++) begin
        while (wr_ret_stamp[p][s].size() > 0 &&
               wr_ret_stamp[p][s][0] + CreditDelay + 1 + WireStages <= cycle) begin
          void'(wr_ret_stamp[p][s].pop_front());
          wr_sure[p][s]++;
        end
      end
    end

    if (rst_n && g >= 0) begin
      bit arrived [S];
      int arrived_port [S];
      bit arrived_start [S];
      bit arrived_last [S];
      bit port_arrived [P];

      // grants against the beats taken
      for (int p = 0; p < P; p++) port_arrived[p] = 1'b0;
      for (int s = 0; s < S; s++) begin
        int p;
        arrived[s]       = slice_wr_valid[s];
        arrived_port[s]  = int'(slice_wr[s].hdr.port);
        arrived_start[s] = 1'b0;
        arrived_last[s]  = slice_wr[s].last;
        p                = arrived_port[s];
        if (arrived[s] && p < P && wr_held[p].size() > 0) begin
          held_wr_t held;
          held = wr_held[p].pop_front();
          port_arrived[p] = 1'b1;
          if (held.slice != s)
            fail($sformatf(
                 "write beat of port %0d for slice %0d reached slice %0d", p, held.slice, s));
          if (held.cycle > g) fail($sformatf("port %0d write beat granted before it was taken", p));
          if (held.cycle < g) wr_landed[p]++;
          if (held.start) begin
            arrived_start[s] = 1'b1;
            if (wr_locked[s])
              fail($sformatf("slice %0d took an op start of port %0d while locked", s, p));
            if (wr_sure[p][s] <= 0)
              fail($sformatf("port %0d took a write credit for slice %0d it cannot hold", p, s));
            wr_sure[p][s]--;
          end
          wr_wait[p] = 0;
        end
      end

      // idle slices, the lock and the wait of op starts left over
      for (int s = 0; s < S; s++) begin
        bit eligible;
        eligible = 1'b0;
        for (int p = 0; p < P; p++) begin
          if (wr_held[p].size() > 0 && wr_held[p][0].cycle <= g && wr_held[p][0].start &&
              wr_held[p][0].slice == s && wr_sure[p][s] > 0)
            eligible = 1'b1;
        end
        if (wr_locked[s] && !arrived[s]) fail($sformatf("slice %0d is locked and took no beat", s));
        if (!wr_locked[s] && eligible && !arrived[s])
          fail($sformatf("slice %0d took no write with an op start holding a credit", s));
      end
      for (int p = 0; p < P; p++) begin
        int s;
        if (!port_arrived[p] && wr_held[p].size() > 0 && wr_held[p][0].cycle <= g) begin
          s = wr_held[p][0].slice;
          if (!wr_held[p][0].start)
            fail($sformatf("port %0d second beat was not taken behind its first", p));
          if (wr_sure[p][s] > 0) begin
            if (arrived_start[s]) wr_wait[p]++;
            if (wr_wait[p] > max_wr_wait) max_wr_wait = wr_wait[p];
            if (wr_wait[p] > P - 1)
              fail($sformatf("port %0d write passed over %0d times", p, wr_wait[p]));
          end else begin
            wr_wait[p] = 0;
          end
        end
      end
      for (int s = 0; s < S; s++) begin
        if (arrived[s]) wr_locked[s] = !arrived_last[s];
      end

      // ready in cycle g + 1
      for (int p = 0; p < P; p++) begin
        bit left_over;
        left_over = wr_held[p].size() > 0 && wr_held[p][0].cycle <= g;
        if (wr_ready_hist[p][(g+1)%4] != (active_hist[(g+1)%4] && !left_over))
          fail($sformatf("port %0d write ready wrong last cycle", p));
      end
    end
  end

  // READ QUEUE
  // The crossbar may take the oldest waiting request of a port and the one behind it, the latter
  // only to another slice. A take in cycle t reaches the slice in cycle t + WireStages, so this
  // block rebuilds each port's queue as it stood in cycle t from the port handshakes and the
  // slice arrivals, and checks the arrivals of cycle t + WireStages against it.
  always @(posedge clk) begin
    int t;
    int index;
    t     = cycle - WireStages;
    index = cycle % 4;
    for (int p = 0; p < P; p++) begin
      rd_offer_hist[p][index] = rst_n && port_rd_valid[p];
      rd_ready_hist[p][index] = rst_n && port_rd_ready[p];
    end
    active_hist[index] = active;

    for (int p = 0; p < P; p++) begin
      for (int s = 0; s < S; s++) begin
        while (rd_ret_stamp[p][s].size() > 0 &&
               rd_ret_stamp[p][s][0] + CreditDelay + 1 + WireStages <= cycle) begin
          void'(rd_ret_stamp[p][s].pop_front());
          rd_sure[p][s]++;
        end
      end
    end

    if (rst_n && t >= 0) begin
      int  count [P];         // waiting in the crossbar in cycle t
      int  offered [P];       // candidates in cycle t, 1 or 2
      bit  arrived [S];
      int  arrived_port [S];
      int  taken [P];
      bit  first_taken [P];
      bit  second_taken [P];
      int  back;

      back = t % 4;

      // queue in cycle t
      for (int p = 0; p < P; p++) begin
        count[p] = 0;
        while (count[p] < rd_queued[p].size() && rd_queued[p][count[p]].cycle < t) count[p]++;
        if (count[p] > ReadQueueDepth)
          fail($sformatf("port %0d has %0d reads waiting in the crossbar", p, count[p]));
        if (count[p] == ReadQueueDepth) rd_queue_full++;
        if (rd_ready_hist[p][back] && count[p] >= ReadQueueDepth)
          fail($sformatf("port %0d read taken in cycle %0d with a full queue", p, t));
        if (active_hist[back] && !rd_ready_hist[p][back] && count[p] < ReadQueueDepth)
          fail($sformatf("port %0d read refused in cycle %0d with room in the queue", p, t));
        offered[p] = 0;
        if (rd_queued[p].size() > 0 && rd_queued[p][0].cycle <= t) begin
          offered[p] = 1;
          if (rd_queued[p].size() > 1 && rd_queued[p][1].cycle <= t &&
              rd_queued[p][1].slice != rd_queued[p][0].slice)
            offered[p] = 2;
        end
        taken[p]        = 0;
        first_taken[p]  = 1'b0;
        second_taken[p] = 1'b0;
      end

      // arrivals against the candidates
      for (int s = 0; s < S; s++) begin
        arrived[s] = slice_rd_valid[s];
        arrived_port[s] = int'(slice_rd[s].port);
        if (slice_rd_valid[s] && arrived_port[s] < P) begin
          int p;
          p = arrived_port[s];
          taken[p]++;
          if (offered[p] >= 1 && rd_queued[p][0].slice == s && rd_queued[p][0].req == slice_rd[s]) begin
            first_taken[p] = 1'b1;
          end else if (offered[p] == 2 && rd_queued[p][1].slice == s &&
                       rd_queued[p][1].req == slice_rd[s]) begin
            second_taken[p] = 1'b1;
          end else begin
            fail($sformatf("slice %0d got a read of port %0d that was not a candidate", s, p));
          end
          if (rd_sure[p][s] <= 0)
            fail($sformatf("port %0d took a read credit for slice %0d it cannot hold", p, s));
        end
      end

      // work conservation, heads ahead of second candidates, fairness
      for (int s = 0; s < S; s++) begin
        bit eligible;
        bit head_waits;
        eligible   = 1'b0;
        head_waits = 1'b0;
        for (int p = 0; p < P; p++) begin
          for (int k = 0; k < offered[p]; k++) begin
            if (rd_queued[p][k].slice == s && rd_sure[p][s] > 0) begin
              eligible = 1'b1;
              if (k == 0) head_waits = 1'b1;
            end
          end
        end
        if (eligible && !arrived[s])
          fail($sformatf("slice %0d took no read with a request holding a credit", s));
        if (head_waits && arrived[s] && arrived_port[s] < P && second_taken[arrived_port[s]] &&
            rd_queued[arrived_port[s]][1].slice == s)
          fail($sformatf("slice %0d took a second candidate ahead of a head", s));
      end
      for (int p = 0; p < P; p++) begin
        int s;
        if (offered[p] == 0 || first_taken[p]) begin
          rd_wait[p] = 0;
        end else begin
          s = rd_queued[p][0].slice;
          if (rd_sure[p][s] > 0) begin
            if (arrived[s] && arrived_port[s] != p) rd_wait[p]++;
            if (rd_wait[p] > max_rd_wait) max_rd_wait = rd_wait[p];
            if (rd_wait[p] > P - 1)
              fail($sformatf("port %0d read at the head passed over %0d times", p, rd_wait[p]));
          end else begin
            rd_wait[p] = 0;
          end
        end
      end

      // remove what was taken, credits as of cycle t + 1
      for (int p = 0; p < P; p++) begin
        if (taken[p] == 2) rd_two_taken++;
        if (second_taken[p] && !first_taken[p]) rd_second_ahead++;
        if (second_taken[p]) rd_queued[p].delete(1);
        if (first_taken[p]) rd_queued[p].delete(0);
      end
      for (int s = 0; s < S; s++) begin
        if (arrived[s] && arrived_port[s] < P) rd_sure[arrived_port[s]][s]--;
      end
    end
  end

  // SLICE MODELS: REQUEST SIDE
  always @(posedge clk) begin
    for (int s = 0; s < S; s++) begin
      for (int p = 0; p < P; p++) begin
        slice_rd_credit[s][p] <= 1'b0;
        slice_wr_credit[s][p] <= 1'b0;
      end

      if (rst_n && slice_rd_valid[s]) begin
        rd_req_t req;
        int      p;
        req = slice_rd[s];
        p   = int'(req.port);
        rd_got++;
        if (exp_rd[p][s].size() == 0) begin
          fail($sformatf("slice %0d got an unexpected read from port %0d", s, p));
        end else begin
          if (exp_rd[p][s][0] != req)
            fail($sformatf("slice %0d read from port %0d out of order or corrupted", s, p));
          void'(exp_rd[p][s].pop_front());
        end
        slice_fifo[s][p].push_back(req);
        if (slice_fifo[s][p].size() > RD_CREDITS)
          fail($sformatf("slice %0d read FIFO of port %0d overflows", s, p));
      end

      if (rst_n && slice_wr_valid[s]) begin
        wr_beat_t beat;
        int       p;
        beat = slice_wr[s];
        p    = int'(beat.hdr.port);
        wr_got++;
        if (exp_wr[p][s].size() == 0) begin
          fail($sformatf("slice %0d got an unexpected write beat from port %0d", s, p));
        end else begin
          if (exp_wr[p][s][0] != beat)
            fail($sformatf("slice %0d write beat from port %0d out of order or corrupted", s, p));
          void'(exp_wr[p][s].pop_front());
        end
        if (wr_open[s] && wr_open_port[s] != p)
          fail($sformatf(
               "slice %0d write ops of ports %0d and %0d interleave", s, wr_open_port[s], p));
        if (!wr_open[s]) begin
          wdb_ops[s][p]++;
          if (wdb_ops[s][p] > WR_CREDITS)
            fail($sformatf("slice %0d write buffer of port %0d overflows", s, p));
        end
        wr_open[s]      = !beat.last;
        wr_open_port[s] = p;
        if (beat.last) wdb_done[s][p]++;
      end

      if (rst_n) begin
        for (int p = 0; p < P; p++) begin
          if (slice_fifo[s][p].size() > 0 && chance(credit_rate)) begin
            void'(slice_fifo[s][p].pop_front());
            slice_rd_credit[s][p] <= 1'b1;
            rd_ret_stamp[p][s].push_back(cycle);
          end
          if (wdb_done[s][p] > 0 && chance(credit_rate / 2)) begin
            wdb_done[s][p]--;
            wdb_ops[s][p]--;
            slice_wr_credit[s][p] <= 1'b1;
            wr_ret_stamp[p][s].push_back(cycle);
          end
        end
      end
    end
  end

  // SLICE MODELS: RESPONSE QUEUES
  function automatic rd_rsp_t make_rsp(int s, int p);
    rd_rsp_t rsp;
    rsp.port   = PORT_W'(p);
    rsp.slot   = RB_SLOT_W'($urandom);
    rsp.beat   = 1'($urandom);
    rsp.last   = 1'($urandom);
    rsp.resp   = axi_resp_e'($urandom_range(3));
    rsp.data   = {{6{$urandom}}, 8'(s), 24'($urandom), 32'(rsp_seq[s][p])};
    rsp.poison = WORDS_PER_BEAT'($urandom);
    rsp_seq[s][p]++;
    return rsp;
  endfunction

  function automatic wr_ack_t make_ack(int s, int p);
    wr_ack_t ack;
    ack.port = PORT_W'(p);
    ack.slot = {2'(ack_seq[s][p]), 3'(s)};
    ack.resp = axi_resp_e'(ack_seq[s][p] >> 2);
    ack_seq[s][p]++;
    return ack;
  endfunction

  always @(posedge clk) begin
    for (int s = 0; s < S; s++) begin
      for (int p = 0; p < P; p++) begin
        bit rsp_free;
        bit ack_free;
        int unsigned rate;
        rate     = skew ? rsp_rate_of[s][p] : rsp_rate;
        rsp_free = !slice_rsp_valid[s][p];
        ack_free = !slice_ack_valid[s][p];
        if (rst_n && slice_rsp_valid[s][p] && slice_rsp_ready[s][p]) begin
          exp_rsp[p][s].push_back(slice_rsp[s][p]);
          rsp_sent++;
          rsp_free = 1'b1;
          slice_rsp_valid[s][p] <= 1'b0;
        end
        if (rst_n && slice_ack_valid[s][p] && slice_ack_ready[s][p]) begin
          exp_ack[p][s].push_back(slice_ack[s][p]);
          ack_sent++;
          ack_free = 1'b1;
          slice_ack_valid[s][p] <= 1'b0;
        end
        if (rsp_free && traffic && (saturate || chance(rate))) begin
          slice_rsp[s][p]       <= make_rsp(s, p);
          slice_rsp_valid[s][p] <= 1'b1;
        end
        if (ack_free && traffic && (saturate || chance(rate / 2))) begin
          slice_ack[s][p]       <= make_ack(s, p);
          slice_ack_valid[s][p] <= 1'b1;
        end
      end
    end
  end

  // RESPONSE LANDINGS
  // As for the write beats, a beat taken from a slice in cycle t is granted in some cycle
  // g >= t and seen at the port in g + WireStages. It waits for at most S - 1 grants to other
  // slices from cycle t, a port takes a beat in every cycle in which one is waiting, and the
  // slice's ready in cycle g + 1 is high exactly when no beat taken by cycle g is left over.
  always @(posedge clk) begin
    int  g;
    bit  got [2][P];
    int  from [2][P];
    g = cycle - WireStages;
    for (int s = 0; s < S; s++) begin
      for (int p = 0; p < P; p++) begin
        rsp_ready_hist[0][s][p][cycle%4] = rst_n && slice_rsp_ready[s][p];
        rsp_ready_hist[1][s][p][cycle%4] = rst_n && slice_ack_ready[s][p];
      end
    end
    for (int p = 0; p < P; p++) begin
      got[0][p]  = port_rsp_valid[p];
      from[0][p] = int'(port_rsp[p].data[63:56]);
      got[1][p]  = port_ack_valid[p];
      from[1][p] = int'(port_ack[p].slot[2:0]);
    end

    if (rst_n && g >= 0) begin
      for (int channel = 0; channel < 2; channel++) begin
        string kind;
        kind = (channel == 0) ? "response" : "ack";
        for (int p = 0; p < P; p++) begin
          int s;
          s = from[channel][p];
          if (got[channel][p] && s < S && rsp_held[channel][s][p].size() > 0) begin
            int taken;
            taken = rsp_held[channel][s][p].pop_front();
            if (taken > g)
              fail($sformatf("slice %0d beat to port %0d granted before it was taken", s, p));
            if (taken < g) rsp_landed[channel][s][p]++;
            rsp_wait[channel][s][p] = 0;
          end
          for (int t = 0; t < S; t++) begin
            bit left_over;
            int waited;
            left_over = rsp_held[channel][t][p].size() > 0 && rsp_held[channel][t][p][0] <= g;
            if (left_over) begin
              if (!got[channel][p])
                fail($sformatf("port %0d took no %0s with slice %0d waiting", p, kind, t));
              rsp_wait[channel][t][p]++;
              waited = rsp_wait[channel][t][p];
              if (channel == 0 && waited > max_rsp_wait) max_rsp_wait = waited;
              if (channel == 1 && waited > max_ack_wait) max_ack_wait = waited;
              if (waited > S - 1)
                fail($sformatf("slice %0d %0s to port %0d waited %0d grants", t, kind, p, waited));
            end
            if (rsp_ready_hist[channel][t][p][(g+1)%4] != (active_hist[(g+1)%4] && !left_over))
              fail($sformatf("slice %0d %0s ready to port %0d wrong last cycle", t, kind, p));
          end
        end
      end
    end

    if (rst_n) begin
      for (int s = 0; s < S; s++) begin
        for (int p = 0; p < P; p++) begin
          if (slice_rsp_valid[s][p] && slice_rsp_ready[s][p]) rsp_held[0][s][p].push_back(cycle);
          if (slice_ack_valid[s][p] && slice_ack_ready[s][p]) rsp_held[1][s][p].push_back(cycle);
        end
      end
    end
  end

  // PORT RECEIVERS
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (rst_n && port_rsp_valid[p]) begin
        rd_rsp_t rsp;
        int      s;
        rsp = port_rsp[p];
        s   = int'(rsp.data[63:56]);
        rsp_got++;
        if (saturate) sat_busy[p]++;
        if (rsp.port != PORT_W'(p) || s >= S) begin
          fail($sformatf("port %0d got a response for port %0d from slice %0d", p, rsp.port, s));
        end else if (exp_rsp[p][s].size() == 0) begin
          fail($sformatf("port %0d got an unexpected response from slice %0d", p, s));
        end else begin
          if (exp_rsp[p][s][0] != rsp)
            fail($sformatf("port %0d response from slice %0d out of order or corrupted", p, s));
          void'(exp_rsp[p][s].pop_front());
        end
      end
      if (rst_n && port_ack_valid[p]) begin
        wr_ack_t ack;
        int      s;
        ack = port_ack[p];
        s   = int'(ack.slot[2:0]);
        ack_got++;
        if (ack.port != PORT_W'(p) || s >= S) begin
          fail($sformatf("port %0d got an ack for port %0d from slice %0d", p, ack.port, s));
        end else if (exp_ack[p][s].size() == 0) begin
          fail($sformatf("port %0d got an unexpected ack from slice %0d", p, s));
        end else begin
          if (exp_ack[p][s][0] != ack)
            fail($sformatf("port %0d ack from slice %0d out of order", p, s));
          void'(exp_ack[p][s].pop_front());
        end
      end
    end
  end

  // RESET CHECK
  always @(posedge clk) begin
    if (reset_seen && !active) begin
      if (port_rd_ready != '0 || port_wr_ready != '0 || slice_rsp_ready != '0 || slice_ack_ready != '0)
        fail("a transfer was taken during or right after reset");
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  function automatic int pending();
    int count;
    count = 0;
    for (int p = 0; p < P; p++) begin
      for (int s = 0; s < S; s++) begin
        count += exp_rd[p][s].size() + exp_wr[p][s].size() + exp_rsp[p][s].size() +
                 exp_ack[p][s].size();
      end
      count += int'(port_rd_valid[p]) + int'(port_wr_valid[p]);
    end
    for (int s = 0; s < S; s++) begin
      for (int p = 0; p < P; p++)
      count += int'(slice_rsp_valid[s][p]) + int'(slice_ack_valid[s][p]);
    end
    return count;
  endfunction

  // SEQUENCE
  initial begin
    int seed;
    rst_n = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    traffic = 1'b0;
    saturate = 1'b0;
    skew = 1'b0;
    rd_rate = 60;
    wr_rate = 50;
    rsp_rate = 50;
    credit_rate = 40;
    for (int p = 0; p < P; p++) begin
      rd_seq[p]    = 0;
      wr_landed[p] = 0;
      for (int s = 0; s < S; s++) begin
        rsp_landed[0][s][p] = 0;
        rsp_landed[1][s][p] = 0;
      end
    end
    max_ack_wait = 0;
    for (int s = 0; s < S; s++) begin
      for (int p = 0; p < P; p++) begin
        rsp_seq[s][p] = 0;
        ack_seq[s][p] = 0;
      end
    end
    port_rd_valid   = '0;
    port_wr_valid   = '0;
    port_rd         = '0;
    port_wr         = '0;
    port_rd_slice   = '0;
    port_wr_slice   = '0;
    slice_rsp_valid = '0;
    slice_ack_valid = '0;
    for (int s = 0; s < S; s++) begin
      for (int p = 0; p < P; p++) begin
        slice_rsp[s][p] = '0;
        slice_ack[s][p] = '0;
      end
    end
    slice_rd_credit = '0;
    slice_wr_credit = '0;
    model_reset();

    // requests presented during reset must wait for it to end
    traffic = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // random traffic with a reset in the middle
    repeat (ResetCycle) @(posedge clk);
    rd_rate = $urandom_range(30, 90);
    wr_rate = $urandom_range(30, 90);
    credit_rate = $urandom_range(10, 60);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (TrafficCycles - ResetCycle) @(posedge clk);

    // streaming reads with fast credit returns, so the queues drain two at a time
    rd_rate = 100;
    credit_rate = 90;
    repeat (StreamCycles) @(posedge clk);
    rd_rate = 60;
    credit_rate = 40;

    // a rate of its own for every source, so that the landing entries fill and drain in
    // uneven patterns
    for (int p = 0; p < P; p++) begin
      rd_rate_of[p] = $urandom_range(5, 100);
      wr_rate_of[p] = $urandom_range(5, 100);
      for (int s = 0; s < S; s++) rsp_rate_of[s][p] = $urandom_range(5, 100);
    end
    credit_rate = $urandom_range(20, 90);
    skew = 1'b1;
    repeat (SkewCycles) @(posedge clk);
    skew = 1'b0;
    credit_rate = 40;

    // saturated responses: every port must take a beat every cycle
    for (int p = 0; p < P; p++) sat_busy[p] = 0;
    saturate = 1'b1;
    repeat (20) @(posedge clk);
    for (int p = 0; p < P; p++) sat_busy[p] = 0;
    repeat (SaturateCycles) @(posedge clk);
    saturate = 1'b0;
    for (int p = 0; p < P; p++) begin
      if (sat_busy[p] < SaturateCycles - 2)
        fail(
          $sformatf(
          "port %0d took %0d response beats in %0d saturated cycles", p, sat_busy[p], SaturateCycles
          ));
    end

    // drain
    traffic = 1'b0;
    credit_rate = 50;
    while (pending() != 0 && cycle < Watchdog) @(posedge clk);
    repeat (20) @(posedge clk);
    if (cycle >= Watchdog) fail("watchdog expired with work outstanding");
    if (pending() != 0) fail($sformatf("%0d transfers never arrived", pending()));

    $display("reads %0d/%0d, write beats %0d/%0d, responses %0d/%0d, acks %0d/%0d", rd_got,
             rd_sent, wr_got, wr_sent, rsp_got, rsp_sent, ack_got, ack_sent);
    $display("worst waits: read %0d, write %0d, response %0d, ack %0d grants", max_rd_wait,
             max_wr_wait, max_rsp_wait, max_ack_wait);
    $display("read queue: two taken %0d, second ahead of the head %0d, full %0d port cycles",
             rd_two_taken, rd_second_ahead, rd_queue_full);
    if (rd_two_taken == 0 || rd_second_ahead == 0 || rd_queue_full == 0)
      fail("the read queue never took two requests, passed its head or filled");
    if (rd_got == 0 || wr_got == 0 || rsp_got == 0 || ack_got == 0)
      fail("a channel carried no traffic");

    // every landing entry must have held a beat
    begin
      longint fewest_wr;
      longint fewest_rsp;
      longint fewest_ack;
      fewest_wr  = wr_landed[0];
      fewest_rsp = rsp_landed[0][0][0];
      fewest_ack = rsp_landed[1][0][0];
      for (int p = 0; p < P; p++) begin
        if (wr_landed[p] < fewest_wr) fewest_wr = wr_landed[p];
        if (wr_landed[p] == 0) fail($sformatf("port %0d write landing never filled", p));
        for (int s = 0; s < S; s++) begin
          if (rsp_landed[0][s][p] < fewest_rsp) fewest_rsp = rsp_landed[0][s][p];
          if (rsp_landed[1][s][p] < fewest_ack) fewest_ack = rsp_landed[1][s][p];
          if (rsp_landed[0][s][p] == 0)
            fail($sformatf("response landing of slice %0d and port %0d never filled", s, p));
          if (rsp_landed[1][s][p] == 0)
            fail($sformatf("ack landing of slice %0d and port %0d never filled", s, p));
        end
      end
      $display("landings, fewest per entry: write %0d, response %0d, ack %0d", fewest_wr,
               fewest_rsp, fewest_ack);
    end
    if (errors == 0) $display("RESULT: PASS");
    else $display("RESULT: FAIL (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(4 * Watchdog);
    $display("%%Error: cycle watchdog");
    $display("RESULT: FAIL");
    $finish;
  end

endmodule
