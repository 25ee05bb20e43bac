// Behavioural regfile macros for the MSHR proofs; the read word changes only on a read.
module fakeregfile_128x64 (
  input  logic          wclk,
  input  logic          wen_in,
  input  logic [6:0]  waddr_in,
  input  logic [63:0] wdata_in,
  // verilator lint_off UNUSEDSIGNAL
  input  logic [63:0] wmask_in,
  // verilator lint_on UNUSEDSIGNAL
  input  logic          rclk,
  input  logic          ren_in,
  input  logic [6:0]  raddr_in,
  output logic [63:0] rdata_out
);

  logic [63:0] memory_q[128];

  always_ff @(posedge wclk) begin
    if (wen_in) memory_q[waddr_in] <= wdata_in;
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory_q[raddr_in];
  end

endmodule

module fakeregfile_64x64 (
  input  logic          wclk,
  input  logic          wen_in,
  input  logic [5:0]  waddr_in,
  input  logic [63:0] wdata_in,
  // verilator lint_off UNUSEDSIGNAL
  input  logic [63:0] wmask_in,
  // verilator lint_on UNUSEDSIGNAL
  input  logic          rclk,
  input  logic          ren_in,
  input  logic [5:0]  raddr_in,
  output logic [63:0] rdata_out
);

  logic [63:0] memory_q[64];

  always_ff @(posedge wclk) begin
    if (wen_in) memory_q[waddr_in] <= wdata_in;
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory_q[raddr_in];
  end

endmodule

module fakeregfile_32x46 (
  input  logic          wclk,
  input  logic          wen_in,
  input  logic [4:0]  waddr_in,
  input  logic [45:0] wdata_in,
  // verilator lint_off UNUSEDSIGNAL
  input  logic [45:0] wmask_in,
  // verilator lint_on UNUSEDSIGNAL
  input  logic          rclk,
  input  logic          ren_in,
  input  logic [4:0]  raddr_in,
  output logic [45:0] rdata_out
);

  logic [45:0] memory_q[32];

  always_ff @(posedge wclk) begin
    if (wen_in) memory_q[waddr_in] <= wdata_in;
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= memory_q[raddr_in];
  end

endmodule
