// Credit counter for one (port, slice) pair, with the return pulses delayed by the wire stages.
module slc_xbar_credit #(
  parameter int unsigned INIT          = 8,
  parameter int unsigned RETURN_STAGES = 2,
  localparam int unsigned CountW = $clog2(INIT + 1)
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              take_i,       // request accepted at the port
  input  logic              give_i,       // pulse from the slice
  output logic              available_o
);

  `include "slc_assert.svh"

  logic [RETURN_STAGES-1:0] give_q;
  logic                     give;
  logic [CountW-1:0] count_q, count_d;

  assign give = give_q[RETURN_STAGES-1];

  always_comb begin
    count_d = count_q;
    if (take_i && !give) count_d = count_q - 1'b1;
    if (give && !take_i) count_d = count_q + 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      give_q  <= '0;
      count_q <= CountW'(INIT);
    end else begin
      give_q  <= {give_q[RETURN_STAGES-2:0], give_i};
      count_q <= count_d;
    end
  end

  assign available_o = (count_q != '0);

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(credit_not_negative_a, take_i |-> count_q != '0)
  `SLC_ASSERT(credit_not_above_init_a, give |-> count_q < CountW'(INIT))
  `SLC_ASSERT(credit_in_range_a, count_q <= CountW'(INIT))
  // verilog_format: on

endmodule
