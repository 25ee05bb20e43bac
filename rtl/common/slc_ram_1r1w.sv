// Two-port RAM wrapper with one read and one write port; read data one cycle later.
// A read of the address written in the same cycle returns the old word.
module slc_ram_1r1w #(
  parameter int unsigned WIDTH = 32,
  parameter int unsigned DEPTH = 64,
  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic             clk_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [WIDTH-1:0] wdata_i,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] memory_q [DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) memory_q[waddr_i] <= wdata_i;
    if (re_i) rdata_q <= memory_q[raddr_i];
  end

  assign rdata_o = rdata_q;

endmodule
