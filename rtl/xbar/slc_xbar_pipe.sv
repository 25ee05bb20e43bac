// Fixed-latency register pipeline for a valid-only channel.
module slc_xbar_pipe #(
  parameter type         T      = logic [7:0],
  parameter int unsigned STAGES = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic valid_i,
  input  T     data_i,
  output logic valid_o,
  output T     data_o
);

  logic [STAGES-1:0] valid_q;
  T                  data_q [STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q[0] <= valid_i;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  // The stages never stall, so the payload loads every cycle without an enable and is not reset.
  always_ff @(posedge clk_i) begin
    data_q[0] <= data_i;
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      data_q[stage] <= data_q[stage-1];
    end
  end

  assign valid_o = valid_q[STAGES-1];
  assign data_o  = data_q[STAGES-1];

endmodule
