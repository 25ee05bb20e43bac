// Round-robin arbiter; the pointer moves past the winner when advance_i is set.
module slc_rr_arb #(
  parameter int unsigned N = 4,
  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  logic [N-1:0]    req_i,
  input  logic            advance_i,  // grant taken this cycle
  output logic [N-1:0]    gnt_o,
  output logic [IdxW-1:0] gnt_idx_o,
  output logic            gnt_valid_o
);

  `include "slc_assert.svh"

  logic [N-1:0] mask_q, mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;

  // lowest set bit of each request vector
  assign masked_gnt = masked_req & ~(masked_req - 1'b1);
  assign plain_gnt  = req_i & ~(req_i - 1'b1);

  assign gnt_o       = (|masked_req) ? masked_gnt : plain_gnt;
  assign gnt_valid_o = |req_i;

  always_comb begin
    gnt_idx_o = '0;
    for (int unsigned index = 0; index < N; index++) begin
      if (gnt_o[index]) gnt_idx_o = IdxW'(index);
    end
  end

  // requesters above the winner go first next time
  always_comb begin
    mask_d = mask_q;
    if (advance_i && gnt_valid_o) begin
      mask_d = ~((gnt_o << 1) - 1'b1);
      if (gnt_o[N-1]) mask_d = '1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  // ASSERTIONS
  // verilog_format: off
  `SLC_ASSERT(onehot_grant_a, $onehot0(gnt_o))
  `SLC_ASSERT(grant_is_request_a, (gnt_o & ~req_i) == '0)
  `SLC_ASSERT(advance_needs_grant_a, advance_i |-> gnt_valid_o)
  // verilog_format: on

endmodule
