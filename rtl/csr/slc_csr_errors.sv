// Error log, lost-error count and error counters fed by every slice.
module slc_csr_errors
  import slc_pkg::*;
  import slc_csr_pkg::*;
#(
  parameter int unsigned NUM_SLICES = 8,
  localparam int unsigned KindSumW = $clog2(NUM_SLICES + 1),
  localparam int unsigned LostSumW = $clog2(NUM_SLICES * (ERR_SOURCES + 1) + 1)
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
  input  err_evt_t [NUM_SLICES-1:0]             err_evt_i,
  input  logic [NUM_SLICES-1:0][ERR_LOST_W-1:0] err_lost_i,
  input  logic                                  clear_i,
  output logic                                  log_valid_o,
  output logic                                  log_overflow_o,
  output err_evt_t                              log_o,
  output logic [SLICE_W-1:0]                    log_slice_o,
  output logic [COUNT_W-1:0]                    lost_o,
  output logic [ERR_COUNTERS-1:0][COUNT_W-1:0]  count_o,
  output logic [ERR_COUNTERS-1:0]               cause_o
);

  `include "slc_assert.svh"

  // EVENT REGISTER
  err_evt_t [NUM_SLICES-1:0] events_q;
  logic     [NUM_SLICES-1:0][ERR_LOST_W-1:0] dropped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_q  <= '0;
      dropped_q <= '0;
    end else begin
      events_q  <= err_evt_i;
      dropped_q <= err_lost_i;
    end
  end

  // FIRST EVENT AND SUMS
  logic                                   found;
  logic [SLICE_W-1:0]                     first_slice;
  err_evt_t                               first;
  logic [ERR_COUNTERS-1:0][KindSumW-1:0]  kind_sum;
  logic [LostSumW-1:0]                    arrived;

  always_comb begin
    found       = 1'b0;
    first_slice = '0;
    first       = '0;
    for (int slice = NUM_SLICES - 1; slice >= 0; slice--) begin
      if (events_q[slice].valid) begin
        found       = 1'b1;
        first_slice = SLICE_W'(slice);
        first       = events_q[slice];
      end
    end
  end

  always_comb begin
    kind_sum = '0;
    arrived  = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned counter = 0; counter < ERR_COUNTERS; counter++) begin
        kind_sum[counter] += KindSumW'(events_q[slice].valid &&
                                       (events_q[slice].kind == COUNTED_KIND[counter]));
      end
      arrived += LostSumW'(events_q[slice].valid) + LostSumW'(dropped_q[slice]);
    end
  end

  // LOG
  // A clear takes effect before the errors of its own cycle, so the first of
  // them is logged and the rest are counted as lost.
  logic                log_valid_q;
  err_evt_t            log_q;
  logic [SLICE_W-1:0]  log_slice_q;
  logic                capture;

  assign capture = found && (!log_valid_q || clear_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
      log_slice_q <= '0;
    end else if (capture) begin
      log_valid_q <= 1'b1;
      log_q       <= first;
      log_slice_q <= first_slice;
    end else if (clear_i) begin
      log_valid_q <= 1'b0;
      log_q       <= '0;
      log_slice_q <= '0;
    end
  end

  // SUM REGISTER
  logic [ERR_COUNTERS-1:0][KindSumW-1:0] kind_sum_q;
  logic [LostSumW-1:0]                   lost_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_sum_q <= '0;
      lost_sum_q <= '0;
    end else begin
      kind_sum_q <= kind_sum;
      lost_sum_q <= arrived - LostSumW'(capture);
    end
  end

  // COUNTERS
  // A clear drops the lost errors still in the sum register, because they
  // found the log full before the clear.
  logic [ERR_COUNTERS-1:0][COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0]                   lost_q;
  logic [COUNT_W:0]                     lost_next;
  logic                                 overflow_q;

  assign lost_next = (COUNT_W + 1)'(lost_q) + (COUNT_W + 1)'(lost_sum_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      lost_q     <= '0;
      overflow_q <= 1'b0;
    end else begin
      for (int unsigned counter = 0; counter < ERR_COUNTERS; counter++) begin
        count_q[counter] <= count_q[counter] + COUNT_W'(kind_sum_q[counter]);
      end
      if (clear_i) begin
        lost_q     <= '0;
        overflow_q <= 1'b0;
      end else begin
        lost_q     <= lost_next[COUNT_W] ? '1 : lost_next[COUNT_W-1:0];
        overflow_q <= overflow_q || (lost_sum_q != '0);
      end
    end
  end

  always_comb begin
    for (int unsigned counter = 0; counter < ERR_COUNTERS; counter++) begin
      cause_o[counter] = (kind_sum_q[counter] != '0);
    end
  end

  assign log_valid_o    = log_valid_q;
  assign log_overflow_o = overflow_q;
  assign log_o          = log_q;
  assign log_slice_o    = log_slice_q;
  assign lost_o         = lost_q;
  assign count_o        = count_q;

  // ASSERTIONS
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_check
    // verilog_format: off
    `SLC_ASSERT(ErrorKindKnown,
                events_q[slice].valid |-> events_q[slice].kind inside
                {ERR_TAG_CE, ERR_TAG_UE, ERR_DATA_CE, ERR_DATA_UE, ERR_WB_RESP, ERR_FILL})
    // verilog_format: on
  end
  // verilog_format: off
  `SLC_ASSERT(LogHoldsUntilClear, log_valid_q && !clear_i |=> $stable(log_q))
  `SLC_ASSERT(LostNeverDecreases, !clear_i |=> lost_q >= $past(lost_q))
  // verilog_format: on

endmodule
