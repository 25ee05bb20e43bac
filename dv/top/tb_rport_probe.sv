// Ends of read bursts at the request ports, which tell the model when a forwarded read has
// left its write-back entry.
module tb_rport_probe
  import tb_pkg::NPORTS;
  import tb_pkg::cycle;
  import tb_trace_pkg::*;
(
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic [NPORTS-1:0]      rvalid_i,
  input logic [NPORTS-1:0]      rready_i,
  input logic [NPORTS-1:0][5:0] rid_i,
  input logic [NPORTS-1:0]      rlast_i
);

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int port = 0; port < NPORTS; port++) begin
        if (rvalid_i[port] && rready_i[port] && rlast_i[port]) begin
          rlast_seen.push_back('{port: port, id: int'(rid_i[port]), cycle: cycle});
        end
      end
    end
  end

endmodule

bind slc_top tb_rport_probe u_rport_probe (
  .clk_i   (clk_i),
  .rst_ni  (rst_ni),
  .rvalid_i(s_rvalid_o),
  .rready_i(s_rready_i),
  .rid_i   (s_rid_o),
  .rlast_i (s_rlast_o)
);
