// Read request rate of the crossbar under the slc8 offset sweep, with ideal slices.
module tb_slc_xbar_sweep;
  import slc_pkg::*;

  localparam int P = 4;
  localparam int S = 8;
  localparam int SliceBits = 3;
  localparam int IssueDepth = 2;  // issue queue of the port
  localparam int Warmup = 1000;
  localparam int Window = 20000;

  // CLOCK, RESET, DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at time zero, so the reset stage sees an edge

  always #1 clk = ~clk;

  logic     [P-1:0]              port_rd_valid;
  logic     [P-1:0]              port_rd_ready;
  rd_req_t  [P-1:0]              port_rd;
  logic     [P-1:0][SLICE_W-1:0] port_rd_slice;
  logic     [S-1:0]              slice_rd_valid;
  rd_req_t  [S-1:0]              slice_rd;
  logic     [S-1:0][P-1:0]       slice_rd_credit;
  logic     [S-1:0][P-1:0]       arrived_q;
  logic     [S-1:0][P-1:0]       popped_q;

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
    .port_wr_valid_i   ('0),
    .port_wr_ready_o   (),
    .port_wr_i         ('0),
    .port_wr_slice_i   ('0),
    .port_rsp_valid_o  (),
    .port_rsp_o        (),
    .port_ack_valid_o  (),
    .port_ack_o        (),
    .slice_rd_valid_o  (slice_rd_valid),
    .slice_rd_o        (slice_rd),
    .slice_rd_credit_i (slice_rd_credit),
    .slice_wr_valid_o  (),
    .slice_wr_o        (),
    .slice_wr_credit_i ('0),
    .slice_rsp_valid_i ('0),
    .slice_rsp_i       ('0),
    .slice_rsp_ready_o (),
    .slice_ack_valid_i ('0),
    .slice_ack_i       ('0),
    .slice_ack_ready_o ()
  );

  // PORT MODELS
  // Each port splits one line op per cycle into its issue queue. The reads are those of
  // perf_read_bw_offset: 64 B starting 32 B into a line, even lines first, so every read is
  // two one-beat ops on consecutive lines.
  line_addr_t issue [P][$];
  line_addr_t cursor [P][$];
  int         reads [P];
  longint     cycle;
  longint     taken [P];      // requests the slice arbiters took
  longint     two_taken [P];  // cycles with the head and the entry behind it taken
  longint     lost [P];       // cycles the head lost its slice arbiter
  longint     no_credit [P];  // cycles the head waited for a credit
  longint     held [P];       // cycles the port waited on a full crossbar queue
  longint     empty [P];      // cycles the port had nothing to offer

  function automatic longint unsigned sweep_base(int p);
    return 64'h00_1000_0000 + (longint'(p) << 20) + 64 * 37 * p;
  endfunction

  function automatic void next_read(int p);
    longint unsigned address;
    int              line;
    forever begin
      line    = (2 * reads[p]) % 256 + ((2 * reads[p]) / 256) % 2;
      address = sweep_base(p) + 64 * line + 32;
      reads[p]++;
      if ((address % 4096) + 64 <= 4096) break;
    end
    cursor[p].push_back(line_addr_t'(address >> 6));
    cursor[p].push_back(line_addr_t'((address >> 6) + 1));
  endfunction

  always_comb begin
    for (int p = 0; p < P; p++) begin
      port_rd_valid[p]  = rst_n && (issue[p].size() > 0);
      port_rd[p]        = '0;
      port_rd[p].port   = PORT_W'(p);
      port_rd[p].line   = (issue[p].size() > 0) ? issue[p][0] : '0;
      port_rd_slice[p]  = slice_hash(port_rd[p].line, SliceBits);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;
      for (int p = 0; p < P; p++) begin
        bit accepted;
        accepted = port_rd_valid[p] && port_rd_ready[p];
        if (cycle >= Warmup && cycle < Warmup + Window) begin
          taken[p] += int'(dut.u_req.first_take[p]) + int'(dut.u_req.second_take[p]);
          if (dut.u_req.first_take[p] && dut.u_req.second_take[p]) two_taken[p]++;
          if (dut.u_req.first_valid[p] && !dut.u_req.first_take[p]) begin
            if (dut.u_req.rd_credit_ok[dut.u_req.first_slice[p]][p]) lost[p]++;
            else no_credit[p]++;
          end
          if (!port_rd_valid[p]) empty[p]++;
          else if (!accepted) held[p]++;
        end
        if (accepted) void'(issue[p].pop_front());
        if (issue[p].size() < IssueDepth) begin
          if (cursor[p].size() == 0) next_read(p);
          issue[p].push_back(cursor[p].pop_front());
        end
      end
    end
  end

  // SLICE MODELS
  // A slice takes every request into its input FIFO and pops it in the next cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived_q       <= '0;
      popped_q        <= '0;
      slice_rd_credit <= '0;
    end else begin
      for (int s = 0; s < S; s++) begin
        for (int p = 0; p < P; p++) begin
          arrived_q[s][p] <= slice_rd_valid[s] && (slice_rd[s].port == PORT_W'(p));
        end
      end
      popped_q        <= arrived_q;
      slice_rd_credit <= popped_q;
    end
  end

  // SEQUENCE
  initial begin
    real total;
    rst_n = 1'b0;
    cycle = 0;
    for (int p = 0; p < P; p++) begin
      reads[p]     = 0;
      taken[p]     = 0;
      two_taken[p] = 0;
      lost[p]      = 0;
      no_credit[p] = 0;
      held[p]      = 0;
      empty[p]     = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    wait (cycle == Warmup + Window + 1);

    total = 0;
    for (int p = 0; p < P; p++) begin
      $write("port %0d: taken %.3f, two taken %.3f, head lost its slice arbiter %.3f, ", p,
             real'(taken[p]) / Window, real'(two_taken[p]) / Window, real'(lost[p]) / Window);
      $display("head without credit %.3f, port held %.3f, port empty %.3f",
               real'(no_credit[p]) / Window, real'(held[p]) / Window, real'(empty[p]) / Window);
      total += real'(taken[p]);
    end
    $display("FIGURE xbar_read_hit_bw_64b_at32_sweep %.1f B/cycle target none",
             total * BEAT_BYTES / Window);
    $display("RESULT: PASS");
    $finish;
  end

endmodule
