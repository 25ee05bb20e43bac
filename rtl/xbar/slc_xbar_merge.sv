// Per-beat round-robin merge of the slices' queues for one port, then the wire stages.
module slc_xbar_merge #(
  parameter type         T      = logic [7:0],
  parameter int unsigned N      = 8,
  parameter int unsigned STAGES = 2
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic [N-1:0] valid_i,
  input  T     [N-1:0] data_i,
  output logic [N-1:0] ready_o,
  output logic         valid_o,
  output T             data_o
);

  `include "slc_assert.svh"

  localparam int unsigned Width = $bits(T);

  logic [N-1:0]    ready_q;
  logic [N-1:0]    ready_port_q;  // copy that drives only the port
  logic [N-1:0]    land_valid_q;
  logic [N-1:0]    land_valid_d;
  T     [N-1:0]    land_q;
  logic [N-1:0]    offer;
  logic [N-1:0]    request;
  T     [N-1:0]    candidate;
  logic [N-1:0]    grant;
  logic            granted;
  T                selected;

  // LANDING
  // A beat taken from a slice goes straight to the arbiter and lands only if it loses. The ready
  // is low in reset and in the cycle after it, and otherwise says the landing entry is empty.
  assign offer   = valid_i & ready_q;
  assign request = land_valid_q | offer;

  // The ready flop is the complement of the entry's valid flop outside reset, so the two drive an
  // and-or select with no inverter. Both are low in the cycle after reset, when nothing is offered.
  for (genvar source = 0; source < N; source++) begin : g_candidate
    assign candidate[source] = ({Width{land_valid_q[source]}} & land_q[source]) |
                               ({Width{ready_q[source]}} & data_i[source]);
  end

  assign land_valid_d = request & ~grant;

  // Synthesis would otherwise merge the ready with its port copy below, and the port would carry
  // the selects' load. Both copies are kept for that reason.
  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= '0;
      land_valid_q <= '0;
    end else begin
      ready_q      <= ~land_valid_d;
      land_valid_q <= land_valid_d;
    end
  end

  (* keep *)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_port_q <= '0;
    end else begin
      ready_port_q <= ~land_valid_d;
    end
  end

  // The entry reloads from its own candidate every cycle, so it holds while full, samples the
  // input while empty and shares one select per bit with the arbiter's input.
  always_ff @(posedge clk_i) begin
    land_q <= candidate;
  end

  assign ready_o = ready_port_q;

  // ARBITER AND STAGES
  slc_rr_arb #(
    .N(N)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (request),
    .advance_i   (granted),
    .gnt_o       (grant),
    // verilator lint_off PINCONNECTEMPTY
    .gnt_idx_o   (),
    // verilator lint_on PINCONNECTEMPTY
    .gnt_valid_o (granted)
  );

  // one-hot select of the winner
  always_comb begin
    selected = '0;
    for (int unsigned source = 0; source < N; source++) begin
      selected |= {Width{grant[source]}} & candidate[source];
    end
  end

  slc_xbar_pipe #(
    .T      (T),
    .STAGES (STAGES)
  ) u_pipe (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (granted),
    .data_i  (selected),
    .valid_o (valid_o),
    .data_o  (data_o)
  );

  // ASSERTIONS
  for (genvar source = 0; source < N; source++) begin : g_check
    // verilog_format: off
    `SLC_ASSERT(source_hold_a,
                valid_i[source] && !ready_o[source] |=> valid_i[source] && $stable(data_i[source]))
    `SLC_ASSERT(ready_when_empty_a, ready_q[source] |-> !land_valid_q[source])
    `SLC_ASSERT(ready_copy_a, ready_o[source] == ready_q[source])
    `SLC_ASSERT(ready_after_empty_a, $past(rst_ni) && !land_valid_q[source] |-> ready_q[source])
    `SLC_COVER(landed_c, offer[source] && !grant[source])
    `SLC_COVER(landing_granted_c, land_valid_q[source] && grant[source])
    // verilog_format: on
  end

endmodule
