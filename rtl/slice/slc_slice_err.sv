// Merge of the error events of one slice into a single registered event stream.
module slc_slice_err
  import slc_pkg::*;
#(
  parameter int unsigned SOURCES = 4,
  parameter int unsigned DEPTH   = 2
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  err_evt_t [SOURCES-1:0]   evt_i,
  output err_evt_t                 evt_o,
  output logic     [COUNT_W-1:0]   lost_o   // events that found their queue full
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

  logic [COUNT_W:0] lost_sum;

  assign lost_sum = {1'b0, lost_o} + (COUNT_W + 1)'($countones(lost));

  // The loss counter saturates rather than wrapping.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_o  <= '0;
      lost_o <= '0;
    end else begin
      evt_o       <= head[grant_index];
      evt_o.valid <= grant_valid;
      lost_o      <= lost_sum[COUNT_W] ? '1 : lost_sum[COUNT_W-1:0];
    end
  end

  `SLC_COVER(event_lost_c, |lost)

endmodule
