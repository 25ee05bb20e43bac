// Per-beat round-robin merge of the slices' queues for one port, then the wire stages.
module slc_xbar_merge #(
  parameter type         T      = logic [7:0],
  parameter int unsigned N      = 8,
  parameter int unsigned STAGES = 2
) (
  input  logic         clk_i,
  input  logic         rst_ni,
  input  logic         enable_i,
  input  logic [N-1:0] valid_i,
  input  T     [N-1:0] data_i,
  output logic [N-1:0] ready_o,
  output logic         valid_o,
  output T             data_o
);

  `include "slc_assert.svh"

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;

  logic [N-1:0]    request;
  logic [N-1:0]    grant;
  logic [IdxW-1:0] grant_index;
  logic            granted;

  assign request = enable_i ? valid_i : '0;

  slc_rr_arb #(
    .N(N)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (request),
    .advance_i   (granted),
    .gnt_o       (grant),
    .gnt_idx_o   (grant_index),
    .gnt_valid_o (granted)
  );

  assign ready_o = grant;

  slc_xbar_pipe #(
    .T      (T),
    .STAGES (STAGES)
  ) u_pipe (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .valid_i (granted),
    .data_i  (data_i[grant_index]),
    .valid_o (valid_o),
    .data_o  (data_o)
  );

  // ASSERTIONS
  for (genvar source = 0; source < N; source++) begin : g_check
    // verilog_format: off
    `SLC_ASSERT(source_hold_a,
                valid_i[source] && !ready_o[source] |=> valid_i[source] && $stable(data_i[source]))
    // verilog_format: on
  end

endmodule
