// One-entry landing of a tag pipeline issue source, in front of the T0 arbiter.
module slc_tagpipe_land #(
  parameter type T = logic
) (
  input  logic clk_i,
  input  logic rst_ni,

  // Sender
  input  logic valid_i,
  output logic ready_o,  // landing empty
  input  T     data_i,

  // T0 arbiter
  output logic valid_o,
  output T     data_o,
  output logic landed_o,  // valid_o comes from the landing
  input  logic take_i
);

  `include "slc_assert.svh"

  logic full_q;
  logic full_d;
  logic ready_q;  // not full, and low in the first cycle after reset
  T     data_q;

  // An input that finds the landing empty competes at once and lands only when it loses.
  assign full_d = full_q ? !take_i : (valid_i && ready_q && !take_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q  <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      full_q  <= full_d;
      ready_q <= !full_d;
    end
  end

  // The enable is the empty flag alone, so the late take never reaches the data flops.
  always_ff @(posedge clk_i) begin
    if (!full_q) data_q <= data_i;
  end

  assign ready_o  = ready_q;
  assign valid_o  = full_q || (valid_i && ready_q);
  assign data_o   = full_q ? data_q : data_i;
  assign landed_o = full_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(take_has_valid_a, take_i |-> valid_o)
  `SLC_ASSERT(ready_empty_a, ready_q |-> !full_q)
  `SLC_COVER(landed_c, ready_q && valid_i && !take_i)
  `SLC_COVER(landed_taken_c, full_q && take_i)
  `SLC_COVER(landed_waits_c, full_q && !take_i)
  // verilog_format: on

endmodule
