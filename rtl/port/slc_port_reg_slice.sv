// Full register slice: valid, ready and payload all leave from flops, with no bubble.
module slc_port_reg_slice #(
  parameter type T = logic [7:0]
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic in_valid_i,
  output logic in_ready_o,
  input  T     in_data_i,
  output logic out_valid_o,
  input  logic out_ready_i,
  output T     out_data_o
);

  `include "slc_assert.svh"

  logic out_valid_q;
  logic skid_valid_q;
  T     out_data_q;
  T     skid_data_q;
  logic in_fire;
  logic out_load;

  // The skid entry takes a transfer that arrives while the output is held, so ready can be
  // a flop and still allow one transfer per cycle.
  assign in_ready_o = !skid_valid_q;
  assign in_fire    = in_valid_i && in_ready_o;
  assign out_load   = !out_valid_q || out_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else if (out_load) begin
      out_valid_q  <= skid_valid_q || in_fire;
      skid_valid_q <= 1'b0;
    end else if (in_fire) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Payload is not reset
  always_ff @(posedge clk_i) begin
    if (out_load) out_data_q <= skid_valid_q ? skid_data_q : in_data_i;
    if (in_fire && !out_load) skid_data_q <= in_data_i;
  end

  assign out_valid_o = out_valid_q;
  assign out_data_o  = out_data_q;

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(in_stable_a, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i))
  `SLC_ASSERT(out_stable_a, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_data_o))
  `SLC_ASSERT(skid_behind_out_a, skid_valid_q |-> out_valid_q)
  `SLC_ASSERT(skid_fill_a, $rose(skid_valid_q) |-> $past(in_fire && out_valid_q && !out_ready_i))
  `SLC_ASSERT(skid_drain_a, skid_valid_q && out_ready_i |=> out_valid_q && !skid_valid_q)
  `SLC_COVER(back_to_back_c, out_valid_o && out_ready_i && in_fire)
  `SLC_COVER(skid_used_c, skid_valid_q && out_ready_i)
  // verilog_format: on

endmodule
