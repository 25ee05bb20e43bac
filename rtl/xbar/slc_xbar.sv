// Crossbar between the request ports and the slices, with independent credited channels.
module slc_xbar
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
  output logic     [NUM_PORTS-1:0]                 port_rsp_valid_o,
  output rd_rsp_t  [NUM_PORTS-1:0]                 port_rsp_o,
  output logic     [NUM_PORTS-1:0]                 port_ack_valid_o,
  output wr_ack_t  [NUM_PORTS-1:0]                 port_ack_o,

  // SLICE SIDE
  output logic     [NUM_SLICES-1:0]                slice_rd_valid_o,
  output rd_req_t  [NUM_SLICES-1:0]                slice_rd_o,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rd_credit_i,
  output logic     [NUM_SLICES-1:0]                slice_wr_valid_o,
  output wr_beat_t [NUM_SLICES-1:0]                slice_wr_o,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_wr_credit_i,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_valid_i,
  input  rd_rsp_t  [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_i,
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_rsp_ready_o,
  input  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_ack_valid_i,
  input  wr_ack_t  [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_ack_i,
  output logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] slice_ack_ready_o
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

  // Ready stays low in the first cycle after reset, so nothing is taken while the stages reset.
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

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
      .enable_i       (active_q),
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
    rd_req_t [NUM_PORTS-1:0] candidate;
    logic    [PortIdxW-1:0]  grant_index;
    logic                    granted;

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_request
      assign from_first[port]  = first_valid[port] && (first_slice[port] == SLICE_W'(slice));
      assign from_second[port] = second_valid[port] && (second_slice[port] == SLICE_W'(slice));
      assign head_request[port]   = from_first[port] && rd_credit_ok[slice][port];
      assign second_request[port] = from_second[port] && rd_credit_ok[slice][port];
      assign candidate[port]      = from_first[port] ? first[port] : second[port];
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
      .gnt_idx_o   (grant_index),
      .gnt_valid_o (granted)
    );

    assign first_grant[slice]  = rd_grant[slice] & from_first;
    assign second_grant[slice] = rd_grant[slice] & from_second;

    slc_xbar_pipe #(
      .T      (rd_req_t),
      .STAGES (WireStages)
    ) u_pipe (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (granted),
      .data_i  (candidate[grant_index]),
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

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_request
      assign target[port]  = active_q && port_wr_valid_i[port] &&
                             (port_wr_slice_i[port] == SLICE_W'(slice));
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
        lock_d      = !port_wr_i[source].last;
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

    slc_xbar_pipe #(
      .T      (wr_beat_t),
      .STAGES (WireStages)
    ) u_pipe (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .valid_i (accepted),
      .data_i  (port_wr_i[source]),
      .valid_o (slice_wr_valid_o[slice]),
      .data_o  (slice_wr_o[slice])
    );

    // verilog_format: off
    `SLC_ASSERT(one_writer_a, $onehot0(wr_accept[slice]))
    // verilog_format: on
  end

  // PORT READY
  always_comb begin
    port_wr_ready_o = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      port_wr_ready_o |= wr_accept[slice];
    end
  end

  // READ RESPONSES AND WRITE ACKS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rsp
    logic    [NUM_SLICES-1:0] rsp_valid;
    rd_rsp_t [NUM_SLICES-1:0] rsp;
    logic    [NUM_SLICES-1:0] rsp_ready;
    logic    [NUM_SLICES-1:0] ack_valid;
    wr_ack_t [NUM_SLICES-1:0] ack;
    logic    [NUM_SLICES-1:0] ack_ready;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign rsp_valid[slice]               = slice_rsp_valid_i[slice][port];
      assign rsp[slice]                     = slice_rsp_i[slice][port];
      assign slice_rsp_ready_o[slice][port] = rsp_ready[slice];
      assign ack_valid[slice]               = slice_ack_valid_i[slice][port];
      assign ack[slice]                     = slice_ack_i[slice][port];
      assign slice_ack_ready_o[slice][port] = ack_ready[slice];

      // verilog_format: off
      `SLC_ASSERT(rsp_port_a, rsp_valid[slice] |-> rsp[slice].port == PORT_W'(port))
      `SLC_ASSERT(ack_port_a, ack_valid[slice] |-> ack[slice].port == PORT_W'(port))
      // verilog_format: on
    end

    slc_xbar_merge #(
      .T      (rd_rsp_t),
      .N      (NUM_SLICES),
      .STAGES (WireStages)
    ) u_rsp (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .enable_i (active_q),
      .valid_i  (rsp_valid),
      .data_i   (rsp),
      .ready_o  (rsp_ready),
      .valid_o  (port_rsp_valid_o[port]),
      .data_o   (port_rsp_o[port])
    );

    slc_xbar_merge #(
      .T      (wr_ack_t),
      .N      (NUM_SLICES),
      .STAGES (WireStages)
    ) u_ack (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .enable_i (active_q),
      .valid_i  (ack_valid),
      .data_i   (ack),
      .ready_o  (ack_ready),
      .valid_o  (port_ack_valid_o[port]),
      .data_o   (port_ack_o[port])
    );
  end

  // PORT-SIDE CHECKS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    logic                op_open_q;
    logic [SLICE_W-1:0]  op_slice_q;
    line_addr_t          op_line_q;
    logic                wr_fire;

    assign wr_fire = port_wr_valid_i[port] && port_wr_ready_o[port];

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        op_open_q <= 1'b0;
      end else if (wr_fire) begin
        op_open_q <= !port_wr_i[port].last;
      end
    end

    always_ff @(posedge clk_i) begin
      if (wr_fire) begin
        op_slice_q <= port_wr_slice_i[port];
        op_line_q  <= port_wr_i[port].hdr.line;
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
    // verilog_format: on
  end

endmodule
