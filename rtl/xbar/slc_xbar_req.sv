// Port-to-slice half of the crossbar: read requests and write beats with their credits.
module slc_xbar_req
  import slc_pkg::*;
#(
  parameter int unsigned NUM_PORTS  = 4,
  parameter int unsigned NUM_SLICES = 8
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,  // first stage of the crossbar's reset tree

  // PORT SIDE
  input  logic     [NUM_PORTS-1:0]                 port_rd_valid_i,
  output logic     [NUM_PORTS-1:0]                 port_rd_ready_o,
  input  rd_req_t  [NUM_PORTS-1:0]                 port_rd_i,
  input  logic     [NUM_PORTS-1:0][SLICE_W-1:0]    port_rd_slice_i,
  input  logic     [NUM_PORTS-1:0]                 port_wr_valid_i,
  output logic     [NUM_PORTS-1:0]                 port_wr_ready_o,
  input  wr_beat_t [NUM_PORTS-1:0]                 port_wr_i,
  input  logic     [NUM_PORTS-1:0][SLICE_W-1:0]    port_wr_slice_i,

  // SLICE SIDE
  output logic     [NUM_SLICES-1:0]                slice_rd_valid_o,
  output rd_req_t  [NUM_SLICES-1:0]                slice_rd_o,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rd_credit_i,
  output logic     [NUM_SLICES-1:0]                slice_wr_valid_o,
  output wr_beat_t [NUM_SLICES-1:0]                slice_wr_o,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_wr_credit_i
);

  `include "slc_assert.svh"

  // RESET
  logic rst_n;

  slc_rst_stage u_rst_stage (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  localparam int unsigned WireStages = 2;  // slices and ports sit about 2 mm apart
  localparam int unsigned PortIdxW = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned ReadQueueDepth = 4;
  localparam int unsigned ReadW = $bits(rd_req_t);
  localparam int unsigned WriteW = $bits(wr_beat_t);

  // CREDITS
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] rd_grant;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] wr_start;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] rd_credit_ok;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] wr_credit_ok;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_credit_slice
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_credit_port
      slc_xbar_credit #(
        .INIT          (RD_CREDITS),
        .RETURN_STAGES (WireStages)
      ) u_rd_credit (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .take_i      (rd_grant[slice][port]),
        .give_i      (slice_rd_credit_i[slice][port]),
        .available_o (rd_credit_ok[slice][port])
      );

      slc_xbar_credit #(
        .INIT          (WR_CREDITS),
        .RETURN_STAGES (WireStages)
      ) u_wr_credit (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .take_i      (wr_start[slice][port]),
        .give_i      (slice_wr_credit_i[slice][port]),
        .available_o (wr_credit_ok[slice][port])
      );
    end
  end

  // READ QUEUES
  logic    [NUM_PORTS-1:0]              first_valid;
  rd_req_t [NUM_PORTS-1:0]              first;
  logic    [NUM_PORTS-1:0][SLICE_W-1:0] first_slice;
  logic    [NUM_PORTS-1:0]              second_valid;
  rd_req_t [NUM_PORTS-1:0]              second;
  logic    [NUM_PORTS-1:0][SLICE_W-1:0] second_slice;
  logic    [NUM_PORTS-1:0]              first_take;
  logic    [NUM_PORTS-1:0]              second_take;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rd_queue
    slc_xbar_read_queue #(
      .DEPTH(ReadQueueDepth)
    ) u_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .push_valid_i   (port_rd_valid_i[port]),
      .push_ready_o   (port_rd_ready_o[port]),
      .push_i         (port_rd_i[port]),
      .push_slice_i   (port_rd_slice_i[port]),
      .first_valid_o  (first_valid[port]),
      .first_o        (first[port]),
      .first_slice_o  (first_slice[port]),
      .second_valid_o (second_valid[port]),
      .second_o       (second[port]),
      .second_slice_o (second_slice[port]),
      .first_take_i   (first_take[port]),
      .second_take_i  (second_take[port])
    );
  end

  // READ REQUESTS
  // The two candidates of a port never share a slice, so every arbiter sees at most one
  // request per port and the arbiters stay independent. Heads go first, which leaves a second
  // candidate only the cycles that no head wants and keeps the wait of a head as it was.
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] first_grant;
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] second_grant;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_rd
    logic    [NUM_PORTS-1:0] from_first;
    logic    [NUM_PORTS-1:0] from_second;
    logic    [NUM_PORTS-1:0] head_request;
    logic    [NUM_PORTS-1:0] second_request;
    logic    [NUM_PORTS-1:0] request;
    logic                    granted;
    rd_req_t                 selected;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_request
      assign from_first[port]  = first_valid[port] && (first_slice[port] == SLICE_W'(slice));
      assign from_second[port] = second_valid[port] && (second_slice[port] == SLICE_W'(slice));
      assign head_request[port]   = from_first[port] && rd_credit_ok[slice][port];
      assign second_request[port] = from_second[port] && rd_credit_ok[slice][port];
    end

    assign request = (head_request != '0) ? head_request : second_request;

    slc_rr_arb #(
      .N(NUM_PORTS)
    ) u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .req_i       (request),
      .advance_i   (granted),
      .gnt_o       (rd_grant[slice]),
      // verilator lint_off PINCONNECTEMPTY
      .gnt_idx_o   (),
      // verilator lint_on PINCONNECTEMPTY
      .gnt_valid_o (granted)
    );

    assign first_grant[slice]  = rd_grant[slice] & from_first;
    assign second_grant[slice] = rd_grant[slice] & from_second;

    // one-hot select over both candidates of every port
    always_comb begin
      selected = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        selected |= {ReadW{first_grant[slice][port]}} & first[port];
        selected |= {ReadW{second_grant[slice][port]}} & second[port];
      end
    end

    slc_xbar_pipe #(
      .T      (rd_req_t),
      .STAGES (WireStages)
    ) u_pipe (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (granted),
      .data_i  (selected),
      .valid_o (slice_rd_valid_o[slice]),
      .data_o  (slice_rd_o[slice])
    );

    // verilog_format: off
    `SLC_ASSERT(one_candidate_per_port_a, (from_first & from_second) == '0)
    // verilog_format: on
  end

  always_comb begin
    first_take  = '0;
    second_take = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      first_take |= first_grant[slice];
      second_take |= second_grant[slice];
    end
  end

  // WRITE LANDING
  // A beat taken from the port goes straight to the arbiter of its slice and lands only if it is
  // not accepted. The ready is low in reset and in the cycle after it, and otherwise says the
  // landing entry is empty, so a landed beat holds the port until it has left.
  logic     [NUM_PORTS-1:0]              wr_ready_q;
  logic     [NUM_PORTS-1:0]              wr_ready_port_q;  // copy that drives only the port
  logic     [NUM_PORTS-1:0]              wr_land_valid_q;
  logic     [NUM_PORTS-1:0]              wr_land_valid_d;
  wr_beat_t [NUM_PORTS-1:0]              wr_land_q;
  logic     [NUM_PORTS-1:0][SLICE_W-1:0] wr_land_slice_q;
  logic     [NUM_PORTS-1:0]              wr_offer;
  logic     [NUM_PORTS-1:0]              wr_valid;
  wr_beat_t [NUM_PORTS-1:0]              wr_beat;
  logic     [NUM_PORTS-1:0][SLICE_W-1:0] wr_slice;
  logic     [NUM_PORTS-1:0]              wr_taken;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_wr_land
    assign wr_offer[port] = port_wr_valid_i[port] && wr_ready_q[port];
    assign wr_valid[port] = wr_land_valid_q[port] || wr_offer[port];
    assign wr_beat[port] = ({WriteW{wr_land_valid_q[port]}} & wr_land_q[port]) |
                           ({WriteW{wr_ready_q[port]}} & port_wr_i[port]);
    assign wr_slice[port] = wr_land_valid_q[port] ? wr_land_slice_q[port] : port_wr_slice_i[port];
  end

  assign wr_land_valid_d = wr_valid & ~wr_taken;

  // Synthesis would otherwise merge the ready with its port copy below, and the port would carry
  // the selects' load. Both copies are kept for that reason.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_ready_q      <= '0;
      wr_land_valid_q <= '0;
    end else begin
      wr_ready_q      <= ~wr_land_valid_d;
      wr_land_valid_q <= wr_land_valid_d;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      wr_ready_port_q <= '0;
    end else begin
      wr_ready_port_q <= ~wr_land_valid_d;
    end
  end

  // The entry reloads from its own candidate every cycle, so it holds while full, samples the
  // port while empty and shares one select per bit with the arbiters' input. The ready flop is
  // the complement of the valid flop outside reset, so the two drive an and-or select with no
  // inverter.
  always_ff @(posedge clk_i) begin
    wr_land_q       <= wr_beat;
    wr_land_slice_q <= wr_slice;
  end

  assign port_wr_ready_o = wr_ready_port_q;

  // WRITE BEATS
  // A slice stays locked to one port from the first beat of a line op until its last beat.
  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] wr_accept;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_wr
    logic [NUM_PORTS-1:0] target;
    logic [NUM_PORTS-1:0] request;
    logic [PortIdxW-1:0]  grant_index;
    logic                 granted;
    logic lock_q, lock_d;
    logic [PortIdxW-1:0] lock_port_q, lock_port_d;
    logic [PortIdxW-1:0]  source;
    logic                 accepted;
    wr_beat_t             selected;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_request
      assign target[port]  = wr_valid[port] && (wr_slice[port] == SLICE_W'(slice));
      assign request[port] = !lock_q && target[port] && wr_credit_ok[slice][port];
      assign wr_accept[slice][port] = lock_q ? (target[port] && (lock_port_q == PortIdxW'(port)))
                                             : wr_start[slice][port];
    end

    slc_rr_arb #(
      .N(NUM_PORTS)
    ) u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .req_i       (request),
      .advance_i   (granted),
      .gnt_o       (wr_start[slice]),
      .gnt_idx_o   (grant_index),
      .gnt_valid_o (granted)
    );

    assign source   = lock_q ? lock_port_q : grant_index;
    assign accepted = |wr_accept[slice];

    always_comb begin
      lock_d      = lock_q;
      lock_port_d = lock_port_q;
      if (accepted) begin
        lock_d      = !selected.last;
        lock_port_d = source;
      end
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        lock_q      <= 1'b0;
        lock_port_q <= '0;
      end else begin
        lock_q      <= lock_d;
        lock_port_q <= lock_port_d;
      end
    end

    // one-hot select of the accepted beat
    always_comb begin
      selected = '0;
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        selected |= {WriteW{wr_accept[slice][port]}} & wr_beat[port];
      end
    end

    slc_xbar_pipe #(
      .T      (wr_beat_t),
      .STAGES (WireStages)
    ) u_pipe (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (accepted),
      .data_i  (selected),
      .valid_o (slice_wr_valid_o[slice]),
      .data_o  (slice_wr_o[slice])
    );

    // verilog_format: off
    `SLC_ASSERT(one_writer_a, $onehot0(wr_accept[slice]))
    `SLC_ASSERT(locked_beat_direct_a, lock_q |-> !wr_land_valid_q[lock_port_q])
    // verilog_format: on
  end

  always_comb begin
    wr_taken = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      wr_taken |= wr_accept[slice];
    end
  end

  // PORT-SIDE CHECKS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    logic                op_open_q;
    logic [SLICE_W-1:0]  op_slice_q;
    line_addr_t          op_line_q;

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        op_open_q <= 1'b0;
      end else if (wr_taken[port]) begin
        op_open_q <= !wr_beat[port].last;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_taken[port]) begin
        op_slice_q <= wr_slice[port];
        op_line_q  <= wr_beat[port].hdr.line;
      end
    end

    // verilog_format: off
    `SLC_ASSERT(rd_hold_a,
                port_rd_valid_i[port] && !port_rd_ready_o[port]
                |=> port_rd_valid_i[port] && $stable(port_rd_i[port]) &&
                    $stable(port_rd_slice_i[port]))
    `SLC_ASSERT(wr_hold_a,
                port_wr_valid_i[port] && !port_wr_ready_o[port]
                |=> port_wr_valid_i[port] && $stable(port_wr_i[port]) &&
                    $stable(port_wr_slice_i[port]))
    `SLC_ASSERT(rd_slice_range_a,
                port_rd_valid_i[port] |-> int'(port_rd_slice_i[port]) < NUM_SLICES)
    `SLC_ASSERT(wr_slice_range_a,
                port_wr_valid_i[port] |-> int'(port_wr_slice_i[port]) < NUM_SLICES)
    `SLC_ASSERT(rd_port_field_a, port_rd_valid_i[port] |-> port_rd_i[port].port == PORT_W'(port))
    `SLC_ASSERT(wr_port_field_a,
                port_wr_valid_i[port] |-> port_wr_i[port].hdr.port == PORT_W'(port))
    `SLC_ASSERT(wr_beats_back_to_back_a,
                op_open_q |-> port_wr_valid_i[port] && port_wr_ready_o[port] &&
                              port_wr_slice_i[port] == op_slice_q &&
                              port_wr_i[port].hdr.line == op_line_q)
    `SLC_COVER(wr_landed_c, wr_offer[port] && !wr_taken[port])
    `SLC_COVER(wr_landing_taken_c, wr_land_valid_q[port] && wr_taken[port])
    `SLC_ASSERT(wr_ready_when_empty_a, wr_ready_q[port] |-> !wr_land_valid_q[port])
    `SLC_ASSERT(wr_ready_copy_a, port_wr_ready_o[port] == wr_ready_q[port])
    `SLC_ASSERT(wr_ready_after_empty_a,
                $past(rst_n) && !wr_land_valid_q[port] |-> wr_ready_q[port])
    // verilog_format: on
  end

endmodule
