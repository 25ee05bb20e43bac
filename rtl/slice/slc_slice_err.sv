// Merge of the error events of one slice into a single registered event stream.
module slc_slice_err
  import slc_pkg::*;
#(
  parameter int unsigned SOURCES = 4,
  parameter int unsigned DEPTH   = 4
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  err_evt_t [SOURCES-1:0]   evt_i,
  output err_evt_t                 evt_o,
  output logic                     lost_o   // one cycle per event that found its queue full
);

  `include "slc_assert.svh"

  localparam int unsigned IdxW = (SOURCES > 1) ? $clog2(SOURCES) : 1;

  logic     [SOURCES-1:0] push_ready;
  logic     [SOURCES-1:0] pending;
  logic     [SOURCES-1:0] grant;
  logic     [SOURCES-1:0] lost;
  err_evt_t [SOURCES-1:0] head;
  logic     [IdxW-1:0]    grant_index;
  logic                   grant_valid;

  // SOURCE QUEUES
  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    assign lost[source] = evt_i[source].valid && !push_ready[source];

    slc_fifo #(
      .T     (err_evt_t),
      .DEPTH (DEPTH)
    ) u_fifo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (evt_i[source].valid && push_ready[source]),
      .push_ready_o (push_ready[source]),
      .push_data_i  (evt_i[source]),
      .pop_valid_o  (pending[source]),
      .pop_ready_i  (grant[source]),
      .pop_data_o   (head[source]),
      // verilator lint_off PINCONNECTEMPTY
      // Fullness is taken from push_ready.
      .count_o      ()
      // verilator lint_on PINCONNECTEMPTY
    );
  end

  // OUTPUT
  slc_rr_arb #(
    .N (SOURCES)
  ) u_arb (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .req_i       (pending),
    .advance_i   (grant_valid),
    .gnt_o       (grant),
    .gnt_idx_o   (grant_index),
    .gnt_valid_o (grant_valid)
  );

  // LOSS PULSES
  // Losses in one cycle from several sources leave one pulse each, in the cycles that follow.
  localparam int unsigned LossW = $clog2(SOURCES + 1) + 2;

  logic [LossW-1:0] losses_q;
  logic [LossW:0]   losses_sum;

  assign losses_sum = (LossW + 1)'(losses_q) + (LossW + 1)'($countones(lost)) -
                      (LossW + 1)'(losses_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o    <= '0;
      losses_q <= '0;
    end else begin
      evt_o       <= head[grant_index];
      evt_o.valid <= grant_valid;
      losses_q    <= losses_sum[LossW] ? '1 : losses_sum[LossW-1:0];
    end
  end

  assign lost_o = losses_q != '0;

  // ASSERTIONS
  `SLC_COVER(event_lost_c, |lost)

endmodule
